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
read_slang --top lam_rbuf_pair_formal lam_pkg.sv lam_lcache_pkg.sv lam_lock_mfifo.sv lam_ram_1r1w.sv lam_rbuf.sv lam_rbuf_pair_formal.sv
memory_map -rom-only
prep -top lam_rbuf_pair_formal

[files]
rtl/lam_pkg.sv
rtl/slice/lam_lcache_pkg.sv
rtl/slice/lam_lock_mfifo.sv
rtl/common/lam_ram_1r1w.sv
rtl/slice/lam_rbuf.sv
formal/lam_rbuf_pair_formal.sv
