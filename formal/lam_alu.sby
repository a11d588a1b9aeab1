[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 6

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --top lam_alu_formal lam_pkg.sv lam_alu_pkg.sv lam_alu_lzc.sv lam_alu_int_lane.sv lam_alu_minmax.sv lam_alu_cas.sv lam_alu_funpack.sv lam_alu_fround.sv lam_alu_fadd.sv lam_alu_fp_lane.sv lam_alu_fp.sv lam_alu.sv lam_alu_formal.sv
memory_map -rom-only
prep -top lam_alu_formal

[files]
rtl/lam_pkg.sv
rtl/alu/lam_alu_pkg.sv
rtl/alu/lam_alu_lzc.sv
rtl/alu/lam_alu_int_lane.sv
rtl/alu/lam_alu_minmax.sv
rtl/alu/lam_alu_cas.sv
rtl/alu/lam_alu_funpack.sv
rtl/alu/lam_alu_fround.sv
rtl/alu/lam_alu_fadd.sv
rtl/alu/lam_alu_fp_lane.sv
rtl/alu/lam_alu_fp.sv
rtl/alu/lam_alu.sv
formal/lam_alu_formal.sv
