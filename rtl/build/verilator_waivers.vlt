`verilator_config

// Every build has its own options file, and each declares lam_cfg_pkg.
lint_off -rule DECLFILENAME -file "*/cfg/lam_cfg_*.sv"
