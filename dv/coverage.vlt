`verilator_config

// Only the RTL is measured. The testbench and the bound checkers keep their
// cover groups, which this does not turn off.
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/tests/*"
coverage_off -file "*rtl/chk/*"
coverage_off -file "*/verilated_std.sv"

// The coverage counters that Verilator adds to the package's helper functions
// make their calls look impure where they stand in a case item or an assertion.
lint_off -rule SIDEEFFECT -file "*slice/lam_intake.sv"
lint_off -rule SIDEEFFECT -file "*chk/lam_alu_chk.sv"
