# UNMUTATED UNIT
read_slang --top lam_csr gold/lam_pkg.sv gold/front/lam_csr.sv
setundef -zero
proc
memory
flatten
rename -top gold
design -stash gold

# MUTATED COPY
read_slang --top lam_csr gate/lam_pkg.sv gate/front/lam_csr.sv
setundef -zero
proc
memory
flatten
rename -top gate
design -stash gate

# EQUIVALENCE
# PSLVERR's flop is left unmatched, because its reset value is the mutated
# line. Its output is compared like every other.
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
async2sync
equiv_make -blacklist proofs/lam_csr.unmatched gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
