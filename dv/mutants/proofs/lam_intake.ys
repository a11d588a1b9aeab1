# UNMUTATED UNIT
read_slang --top lam_intake gold/lam_pkg.sv gold/slice/lam_lcache_pkg.sv gold/slice/lam_intake.sv
setundef -zero
proc
memory
flatten
rename -top gold
design -stash gold

# MUTATED COPY
read_slang --top lam_intake gate/lam_pkg.sv gate/slice/lam_lcache_pkg.sv gate/slice/lam_intake.sv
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
