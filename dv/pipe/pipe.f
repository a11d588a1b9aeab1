../../rtl/cfg/lam_cfg_default.sv
../../rtl/lam_pkg.sv
../../rtl/common/lam_ram_1r1w.sv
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
../../rtl/slice/lam_lcache_pkg.sv
../../rtl/slice/lam_secded_pkg.sv
../../rtl/slice/lam_secded_enc.sv
../../rtl/slice/lam_secded_dec.sv
../../rtl/slice/lam_lcache_pipe.sv
../../rtl/slice/lam_lcache_retire.sv
../../rtl/chk/lam_lcache_chk.sv
../../rtl/chk/lam_alu_chk.sv
tb_pipe.sv
