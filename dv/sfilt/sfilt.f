../../rtl/lam_pkg.sv
../../rtl/common/lam_ram_1r1w.sv
../../rtl/slice/lam_sfilt.sv
../../rtl/chk/lam_sfilt_chk.sv
tb_sfilt.sv
