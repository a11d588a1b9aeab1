tb/lam_cov.sv
tb/lam_cov_fp.sv
tb/lam_cov_issue.sv
tb/lam_cov_bi.sv
tb/lam_cov_pair.sv
