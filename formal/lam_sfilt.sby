[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 20

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove: read_slang --top lam_sfilt_formal -G SETS=2 lam_pkg.sv lam_ram_1r1w.sv lam_sfilt.sv lam_sfilt_formal.sv
cover: read_slang --top lam_sfilt_formal -G SETS=2 -G INDUCTION=0 lam_pkg.sv lam_ram_1r1w.sv lam_sfilt.sv lam_sfilt_formal.sv
prep -top lam_sfilt_formal
prove: memory_map
prove: opt -fast

[files]
rtl/lam_pkg.sv
rtl/common/lam_ram_1r1w.sv
rtl/slice/lam_sfilt.sv
formal/lam_sfilt_formal.sv
