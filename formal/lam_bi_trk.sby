[tasks]
bound
cover

[options]
bound: mode bmc
bound: depth 12
cover: mode cover
cover: depth 12

[engines]
bound: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --top lam_bi_trk_formal lam_pkg.sv lam_rr_arb.sv lam_bi_trk_pick.sv lam_bi_trk.sv lam_bi_trk_formal.sv
prep -top lam_bi_trk_formal

[files]
rtl/lam_pkg.sv
rtl/common/lam_rr_arb.sv
rtl/slice/lam_bi_trk_pick.sv
rtl/slice/lam_bi_trk.sv
formal/lam_bi_trk_formal.sv
