[tasks]
prove_small prove small
prove_odd prove odd
prove_eight prove eight
prove_wide_count prove wide_count
cover_small cover small

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
small: read_slang --top lam_bi_trk_formal -G LOCK_SOURCES=2 -G RECALL_SOURCES=2 -G HOSTS=2 -G TIMEOUT_W=3 lam_pkg.sv lam_rr_arb.sv lam_bi_trk_pick.sv lam_bi_trk.sv lam_bi_trk_formal.sv
odd: read_slang --top lam_bi_trk_formal -G LOCK_SOURCES=4 -G RECALL_SOURCES=3 -G HOSTS=3 -G TIMEOUT_W=4 lam_pkg.sv lam_rr_arb.sv lam_bi_trk_pick.sv lam_bi_trk.sv lam_bi_trk_formal.sv
eight: read_slang --top lam_bi_trk_formal -G LOCK_SOURCES=8 -G RECALL_SOURCES=8 -G HOSTS=8 -G TIMEOUT_W=5 lam_pkg.sv lam_rr_arb.sv lam_bi_trk_pick.sv lam_bi_trk.sv lam_bi_trk_formal.sv
wide_count: read_slang --top lam_bi_trk_formal -G LOCK_SOURCES=8 -G RECALL_SOURCES=8 -G HOSTS=8 -G TIMEOUT_W=16 -G CHECK_TIME=0 lam_pkg.sv lam_rr_arb.sv lam_bi_trk_pick.sv lam_bi_trk.sv lam_bi_trk_formal.sv
prep -top lam_bi_trk_formal

[files]
rtl/lam_pkg.sv
rtl/common/lam_rr_arb.sv
rtl/slice/lam_bi_trk_pick.sv
rtl/slice/lam_bi_trk.sv
formal/lam_bi_trk_formal.sv
