# UNMUTATED UNIT
read_slang --top lam_pair gold/lam_pkg.sv gold/common/lam_rr_arb.sv gold/front/lam_pair.sv
setundef -zero
proc
memory
flatten
rename -top gold
design -stash gold

# MUTATED COPY
read_slang --top lam_pair gate/lam_pkg.sv gate/common/lam_rr_arb.sv gate/front/lam_pair.sv
setundef -zero
proc
memory
flatten
rename -top gate
design -stash gate

# EQUIVALENCE
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
async2sync
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple
equiv_induct
equiv_status -assert
