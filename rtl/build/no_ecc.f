../cfg/lam_cfg_no_ecc.sv
-F ../lam_core.f
