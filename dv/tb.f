+incdir+tb
+incdir+tests
+incdir+model
../rtl/chk/lam_alu_chk.sv
../rtl/chk/lam_bi_trk_chk.sv
../rtl/chk/lam_csr_chk.sv
../rtl/chk/lam_fifo_chk.sv
../rtl/chk/lam_flush_chk.sv
../rtl/chk/lam_hport_chk.sv
../rtl/chk/lam_lcache_chk.sv
../rtl/chk/lam_lcache_issue_chk.sv
../rtl/chk/lam_lcache_miss_chk.sv
../rtl/chk/lam_lcache_ready_chk.sv
../rtl/chk/lam_lock_chk.sv
../rtl/chk/lam_lock_mfifo_chk.sv
../rtl/chk/lam_mreq_chk.sv
../rtl/chk/lam_pair_chk.sv
../rtl/chk/lam_pair_park_chk.sv
../rtl/chk/lam_rbuf_chk.sv
../rtl/chk/lam_resp_chk.sv
../rtl/chk/lam_sarb_chk.sv
../rtl/chk/lam_secded_chk.sv
../rtl/chk/lam_sfilt_chk.sv
../rtl/chk/lam_slice_chk.sv
../rtl/chk/lam_top_chk.sv
../rtl/chk/lam_xtbl_chk.sv
tb/lam_tb_if.sv
tb/lam_tb_pkg.sv
tests/lam_test_pkg.sv
tb/lam_mon_issue.sv
tb/lam_tb_chk.sv
tb/tb.sv
