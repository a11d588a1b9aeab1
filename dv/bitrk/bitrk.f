../../rtl/lam_pkg.sv
../../rtl/common/lam_rr_arb.sv
../../rtl/slice/lam_bi_trk_pick.sv
../../rtl/slice/lam_bi_trk.sv
../../rtl/chk/lam_bi_trk_chk.sv
tb_bi_trk.sv
