[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 9

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --top lam_lcache_pipe_formal lam_pkg.sv lam_lcache_pkg.sv lam_secded_pkg.sv lam_secded_enc.sv lam_secded_dec.sv lam_ram_1r1w.sv lam_lcache_pipe.sv lam_lcache_pipe_formal.sv
memory_map -rom-only
prep -top lam_lcache_pipe_formal

[files]
rtl/lam_pkg.sv
rtl/slice/lam_lcache_pkg.sv
rtl/slice/lam_secded_pkg.sv
rtl/slice/lam_secded_enc.sv
rtl/slice/lam_secded_dec.sv
rtl/common/lam_ram_1r1w.sv
rtl/slice/lam_lcache_pipe.sv
formal/lam_lcache_pipe_formal.sv
