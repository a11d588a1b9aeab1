../../rtl/lam_pkg.sv
../../rtl/alu/lam_alu_pkg.sv
../../rtl/alu/lam_alu_lzc.sv
../../rtl/alu/lam_alu_int_lane.sv
../../rtl/alu/lam_alu_minmax.sv
../../rtl/alu/lam_alu_cas.sv
../../rtl/alu/lam_alu_funpack.sv
../../rtl/alu/lam_alu_fround.sv
../../rtl/alu/lam_alu_fadd.sv
../../rtl/alu/lam_alu_fp_lane.sv
../../rtl/alu/lam_alu_fp.sv
../../rtl/alu/lam_alu.sv
../../rtl/chk/lam_alu_chk.sv
lam_alu_ref_pkg.sv
+incdir+.
tb_alu.sv
