../cfg/lam_cfg_no_bi.sv
-F ../lam_core.f
