lam_pkg.sv
// common (infra)
common/lam_rst_sync.sv
common/lam_fifo.sv
common/lam_rr_arb.sv
common/lam_ram_1r1w.sv
common/lam_ram_1rw.sv
// alu (ALU designer)
alu/lam_alu_pkg.sv
alu/lam_alu_lzc.sv
alu/lam_alu_int_lane.sv
alu/lam_alu_minmax.sv
alu/lam_alu_cas.sv
alu/lam_alu_funpack.sv
alu/lam_alu_fround.sv
alu/lam_alu_fadd.sv
alu/lam_alu_fp_lane.sv
alu/lam_alu_fp.sv
alu/lam_alu.sv
// slice: memory manager and responses (memory/response designer)
// slice: core (slice designer)
// front end and top (front designer)
front/lam_hport.sv
front/lam_sarb.sv
front/lam_xtbl.sv
front/lam_csr.sv
lam_top.sv
