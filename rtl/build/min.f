../cfg/lam_cfg_min.sv
-F ../lam_core.f
