[tasks]
merge_gold merge
merge_gate merge
fadd_wide fadd
fadd_narrow fadd

[options]
mode prove
depth 5

[engines]
smtbmc bitwuzla

[script]
merge_gold: read_slang --top lam_alu_fp_merge gold/lam_pkg.sv gold/alu/lam_alu_pkg.sv gold/alu/lam_alu_lzc.sv gold/alu/lam_alu_funpack.sv gold/alu/lam_alu_fround.sv gold/alu/lam_alu_fadd.sv gold/alu/lam_alu_fp_lane.sv gold/alu/lam_alu_fp.sv lam_alu_fp_merge.sv
merge_gate: read_slang --top lam_alu_fp_merge gate/lam_pkg.sv gate/alu/lam_alu_pkg.sv gate/alu/lam_alu_lzc.sv gate/alu/lam_alu_funpack.sv gate/alu/lam_alu_fround.sv gate/alu/lam_alu_fadd.sv gate/alu/lam_alu_fp_lane.sv gate/alu/lam_alu_fp.sv lam_alu_fp_merge.sv
merge: prep -top lam_alu_fp_merge

fadd_wide: read_slang --top lam_alu_fadd -G SIG_W=53 -G EXP_W=13 -G HAS_F64=1 -G HAS_HALF=1 gold/lam_pkg.sv gold/alu/lam_alu_pkg.sv gold/alu/lam_alu_lzc.sv gold/alu/lam_alu_fround.sv gold/alu/lam_alu_fadd.sv
fadd_narrow: read_slang --top lam_alu_fadd -G SIG_W=24 -G EXP_W=10 -G HAS_F64=0 -G HAS_HALF=1 gold/lam_pkg.sv gold/alu/lam_alu_pkg.sv gold/alu/lam_alu_lzc.sv gold/alu/lam_alu_fround.sv gold/alu/lam_alu_fadd.sv
fadd: rename lam_alu_fadd fadd_gold
fadd_wide: read_slang --top lam_alu_fadd -G SIG_W=53 -G EXP_W=13 -G HAS_F64=1 -G HAS_HALF=1 gate/lam_pkg.sv gate/alu/lam_alu_pkg.sv gate/alu/lam_alu_lzc.sv gate/alu/lam_alu_fround.sv gate/alu/lam_alu_fadd.sv
fadd_narrow: read_slang --top lam_alu_fadd -G SIG_W=24 -G EXP_W=10 -G HAS_F64=0 -G HAS_HALF=1 gate/lam_pkg.sv gate/alu/lam_alu_pkg.sv gate/alu/lam_alu_lzc.sv gate/alu/lam_alu_fround.sv gate/alu/lam_alu_fadd.sv
fadd: rename lam_alu_fadd fadd_gate
fadd_wide: read_slang --top lam_alu_fadd_pair -G SIG_W=53 -G EXP_W=13 -G HAS_F64=1 gold/lam_pkg.sv gold/alu/lam_alu_pkg.sv lam_alu_fadd_pair.sv
fadd_narrow: read_slang --top lam_alu_fadd_pair -G SIG_W=24 -G EXP_W=10 -G HAS_F64=0 gold/lam_pkg.sv gold/alu/lam_alu_pkg.sv lam_alu_fadd_pair.sv
fadd: prep -top lam_alu_fadd_pair

[files]
gold
gate
proofs/lam_alu_fp_merge.sv
proofs/lam_alu_fadd_pair.sv
