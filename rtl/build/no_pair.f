../cfg/lam_cfg_no_pair.sv
-F ../lam_core.f
