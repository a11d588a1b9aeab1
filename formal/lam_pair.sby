[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --top lam_pair_formal -G ENTRIES=4 lam_pkg.sv lam_rr_arb.sv lam_pair.sv lam_pair_formal.sv
prep -top lam_pair_formal

[files]
rtl/lam_pkg.sv
rtl/common/lam_rr_arb.sv
rtl/front/lam_pair.sv
formal/lam_pair_formal.sv
