../cfg/lam_cfg_default.sv
-F ../lam_core.f
