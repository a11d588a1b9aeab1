lam_pkg.sv
// common
common/lam_rst_sync.sv
common/lam_fifo.sv
common/lam_rr_arb.sv
common/lam_ram_1r1w.sv
common/lam_ram_1rw.sv
// alu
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
// slice: memory manager and responses
slice/lam_mreq_arb.sv
slice/lam_mreq_issue.sv
slice/lam_mreq_rd.sv
slice/lam_mreq_wr.sv
slice/lam_mreq.sv
slice/lam_resp.sv
// slice: core
slice/lam_lcache_pkg.sv
slice/lam_secded_pkg.sv
slice/lam_secded_enc.sv
slice/lam_secded_dec.sv
slice/lam_lock_mfifo.sv
slice/lam_rbuf.sv
slice/lam_lock.sv
slice/lam_intake.sv
slice/lam_lcache_tag.sv
slice/lam_lcache_miss.sv
slice/lam_lcache_ready.sv
slice/lam_lcache_issue.sv
slice/lam_pair_park.sv
slice/lam_lcache_pipe.sv
slice/lam_lcache_retire.sv
slice/lam_flush.sv
slice/lam_sfilt.sv
slice/lam_bi_trk_pick.sv
slice/lam_bi_trk.sv
slice/lam_slice.sv
// front end and top
front/lam_hport.sv
front/lam_sarb.sv
front/lam_pair.sv
front/lam_xtbl.sv
front/lam_csr.sv
lam_top.sv
