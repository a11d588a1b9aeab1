[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --top lam_pair_park_formal lam_pkg.sv lam_lcache_pkg.sv lam_rr_arb.sv lam_pair_park.sv lam_pair_park_formal.sv
prep -top lam_pair_park_formal

[files]
rtl/lam_pkg.sv
rtl/slice/lam_lcache_pkg.sv
rtl/common/lam_rr_arb.sv
rtl/slice/lam_pair_park.sv
formal/lam_pair_park_formal.sv
