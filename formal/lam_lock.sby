[tasks]
prove_two_sets prove two_sets
prove_one_set prove one_set
cover_two_sets cover two_sets
cover_one_set cover one_set

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
two_sets: read_slang --top lam_lock_formal -G SETS=2 -G WAYS=2 lam_pkg.sv lam_lcache_pkg.sv lam_lock_mfifo.sv lam_lock.sv lam_lock_formal.sv
one_set: read_slang --top lam_lock_formal -G SETS=1 -G WAYS=4 lam_pkg.sv lam_lcache_pkg.sv lam_lock_mfifo.sv lam_lock.sv lam_lock_formal.sv
prep -top lam_lock_formal

[files]
rtl/lam_pkg.sv
rtl/slice/lam_lcache_pkg.sv
rtl/slice/lam_lock_mfifo.sv
rtl/slice/lam_lock.sv
formal/lam_lock_formal.sv
