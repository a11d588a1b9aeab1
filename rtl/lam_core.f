lam_pkg.sv
// common (infra)
common/lam_rst_sync.sv
common/lam_fifo.sv
common/lam_rr_arb.sv
common/lam_ram_1r1w.sv
common/lam_ram_1rw.sv
// alu (ALU designer)
// slice: memory manager and responses (memory/response designer)
// slice: core (slice designer)
// front end and top (front designer)
front/lam_hport.sv
front/lam_sarb.sv
front/lam_xtbl.sv
front/lam_csr.sv
lam_top.sv
