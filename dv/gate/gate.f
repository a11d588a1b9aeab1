+incdir+../tb
+incdir+../tests
+incdir+../model
../tb/lam_tb_if.sv
../tb/lam_tb_pkg.sv
../tests/lam_test_pkg.sv
../tb/lam_tb_chk.sv
../tb/tb.sv
lam_gate_reset_chk.sv
