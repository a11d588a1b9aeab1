../cfg/lam_cfg_no_cas128.sv
-F ../lam_core.f
