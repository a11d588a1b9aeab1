[tasks]
prove
bound
cover

[options]
prove: mode prove
prove: depth 1
bound: mode bmc
bound: depth 28
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc bitwuzla
bound: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove: read_slang --top lam_mreq_wr_formal lam_pkg.sv lam_fifo.sv lam_ram_1r1w.sv lam_rr_arb.sv lam_mreq_arb.sv lam_mreq_issue.sv lam_mreq_wr.sv lam_mreq_wr_formal.sv
cover: read_slang --top lam_mreq_wr_formal -G NARROW=1 -G INDUCTION=0 lam_pkg.sv lam_fifo.sv lam_ram_1r1w.sv lam_rr_arb.sv lam_mreq_arb.sv lam_mreq_issue.sv lam_mreq_wr.sv lam_mreq_wr_formal.sv
bound: read_slang --top lam_mreq_wr_formal -G ANSWERING=1 -G NARROW=1 -G INDUCTION=0 -G DATA_DELAY=1 lam_pkg.sv lam_fifo.sv lam_ram_1r1w.sv lam_rr_arb.sv lam_mreq_arb.sv lam_mreq_issue.sv lam_mreq_wr.sv lam_mreq_wr_formal.sv
prep -top lam_mreq_wr_formal

[files]
rtl/lam_pkg.sv
rtl/common/lam_fifo.sv
rtl/common/lam_ram_1r1w.sv
rtl/common/lam_rr_arb.sv
rtl/slice/lam_mreq_arb.sv
rtl/slice/lam_mreq_issue.sv
rtl/slice/lam_mreq_wr.sv
formal/lam_mreq_wr_formal.sv
