../cfg/lam_cfg_no_half.sv
-F ../lam_core.f
