[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 2

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --top lam_lcache_retire_formal lam_pkg.sv lam_lcache_pkg.sv lam_lcache_retire.sv lam_lcache_retire_formal.sv
memory_map -rom-only
prep -top lam_lcache_retire_formal

[files]
rtl/lam_pkg.sv
rtl/slice/lam_lcache_pkg.sv
rtl/slice/lam_lcache_retire.sv
formal/lam_lcache_retire_formal.sv
