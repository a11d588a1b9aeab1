[tasks]
prove
prove_full
cover

[options]
prove: mode prove
prove: depth 1
prove_full: mode prove
prove_full: depth 1
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc bitwuzla
prove_full: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove: read_slang --top lam_pair_formal -G ENTRIES=4 lam_pkg.sv lam_rr_arb.sv lam_pair.sv lam_pair_formal.sv
prove_full: read_slang --top lam_pair_formal -G ENTRIES=32 lam_pkg.sv lam_rr_arb.sv lam_pair.sv lam_pair_formal.sv
cover: read_slang --top lam_pair_formal -G ENTRIES=4 lam_pkg.sv lam_rr_arb.sv lam_pair.sv lam_pair_formal.sv
prep -top lam_pair_formal

[files]
rtl/lam_pkg.sv
rtl/common/lam_rr_arb.sv
rtl/front/lam_pair.sv
formal/lam_pair_formal.sv
