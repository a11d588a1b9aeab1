# UNMUTATED UNIT
read_slang --top lam_alu_fp_lane gold/lam_pkg.sv gold/alu/lam_alu_pkg.sv gold/alu/lam_alu_lzc.sv gold/alu/lam_alu_funpack.sv gold/alu/lam_alu_fround.sv gold/alu/lam_alu_fadd.sv gold/alu/lam_alu_fp_lane.sv
setundef -zero
proc
memory
flatten
rename -top gold
design -stash gold

# MUTATED COPY
read_slang --top lam_alu_fp_lane gate/lam_pkg.sv gate/alu/lam_alu_pkg.sv gate/alu/lam_alu_lzc.sv gate/alu/lam_alu_funpack.sv gate/alu/lam_alu_fround.sv gate/alu/lam_alu_fadd.sv gate/alu/lam_alu_fp_lane.sv
setundef -zero
proc
memory
flatten
rename -top gate
design -stash gate

# EQUIVALENCE
# The F64 fields of the high element's unpacker are the logic that the
# mutated line adds, so they are left unmatched. The unpacker's outputs are
# still compared.
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
async2sync
equiv_make -blacklist proofs/lam_alu_fp_lane.unmatched gold gate equiv
hierarchy -top equiv
equiv_simple
equiv_induct
equiv_status -assert
