`verilator_config

// Every build has its own options file, and each declares lam_cfg_pkg.
lint_off -rule DECLFILENAME -file "*/cfg/lam_cfg_*.sv"

// The AXI response codes are shared with the testbench's memory model; the
// manager itself tests only the error bit of a response.
lint_off -rule UNUSEDPARAM -file "*/lam_pkg.sv" -match "*AXI_RESP_*"

// The snoop filter and BI tracker sizes are read only by those units, which
// builds without LAM_BI leave out.
lint_off -rule UNUSEDPARAM -file "*/lam_pkg.sv" -match "*SFILT_WAY_W*"
lint_off -rule UNUSEDPARAM -file "*/lam_pkg.sv" -match "*RECALL_IDX_W*"
lint_off -rule UNUSEDPARAM -file "*/lam_pkg.sv" -match "*BI_SOURCES*"
