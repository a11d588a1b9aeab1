[tasks]
prove_skewed prove skewed
prove_one_row prove one_row
cover_skewed cover skewed
cover_one_row cover one_row
prove_holders prove holders
cover_holders cover holders

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
skewed: read_slang --top lam_lock_formal -G ROWS=2 -G WAYS=2 lam_pkg.sv lam_lcache_pkg.sv lam_lock_mfifo.sv lam_lock.sv lam_lock_formal.sv
one_row: read_slang --top lam_lock_formal -G ROWS=1 -G WAYS=4 lam_pkg.sv lam_lcache_pkg.sv lam_lock_mfifo.sv lam_lock.sv lam_lock_formal.sv
holders: read_slang --top lam_lock_formal -G ROWS=2 -G WAYS=2 -G LAM_BI=1 lam_pkg.sv lam_lcache_pkg.sv lam_lock_mfifo.sv lam_rr_arb.sv lam_lock.sv lam_lock_formal.sv
prep -top lam_lock_formal

[files]
rtl/lam_pkg.sv
rtl/slice/lam_lcache_pkg.sv
rtl/slice/lam_lock_mfifo.sv
rtl/common/lam_rr_arb.sv
rtl/slice/lam_lock.sv
formal/lam_lock_formal.sv
