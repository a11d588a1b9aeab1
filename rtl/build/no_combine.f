../cfg/lam_cfg_no_combine.sv
-F ../lam_core.f
