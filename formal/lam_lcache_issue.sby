[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 8

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --top lam_lcache_issue_formal lam_pkg.sv lam_lcache_pkg.sv lam_fifo.sv lam_ram_1r1w.sv lam_lock_mfifo.sv lam_lcache_ready.sv lam_lcache_issue.sv lam_lcache_issue_formal.sv
prep -top lam_lcache_issue_formal

[files]
rtl/lam_pkg.sv
rtl/slice/lam_lcache_pkg.sv
rtl/common/lam_fifo.sv
rtl/common/lam_ram_1r1w.sv
rtl/slice/lam_lock_mfifo.sv
rtl/slice/lam_lcache_ready.sv
rtl/slice/lam_lcache_issue.sv
formal/lam_lcache_issue_formal.sv
