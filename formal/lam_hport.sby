[tasks]
prove_tags prove tags
prove_flush prove flush
cover_tags cover tags
cover_flush cover flush

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
tags: read_slang --top lam_hport_formal -G TAG_MODEL=1 -G CAP=3 -G RESERVE=1 -G ENTRIES=4 -G TAGS=4 lam_pkg.sv lam_lcache_pkg.sv lam_fifo.sv lam_rr_arb.sv lam_hport.sv lam_sarb.sv lam_hport_formal.sv
flush: read_slang --top lam_hport_formal -G TAG_MODEL=0 lam_pkg.sv lam_lcache_pkg.sv lam_fifo.sv lam_rr_arb.sv lam_hport.sv lam_sarb.sv lam_hport_formal.sv
prep -top lam_hport_formal

[files]
rtl/lam_pkg.sv
rtl/slice/lam_lcache_pkg.sv
rtl/common/lam_fifo.sv
rtl/common/lam_rr_arb.sv
rtl/front/lam_hport.sv
rtl/front/lam_sarb.sv
formal/lam_hport_formal.sv
