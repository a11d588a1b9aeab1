../../rtl/lam_pkg.sv
../../rtl/slice/lam_lcache_pkg.sv
../../rtl/common/lam_fifo.sv
../../rtl/common/lam_rr_arb.sv
../../rtl/front/lam_hport.sv
../../rtl/front/lam_sarb.sv
../../rtl/chk/lam_fifo_chk.sv
../../rtl/chk/lam_hport_chk.sv
../../rtl/chk/lam_sarb_chk.sv
tb_hport_pair.sv
