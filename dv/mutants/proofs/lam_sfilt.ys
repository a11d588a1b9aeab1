# UNMUTATED UNIT
read_slang --top lam_sfilt -G SETS=64 gold/lam_pkg.sv proofs/lam_ram_1r1w_box.sv gold/slice/lam_sfilt.sv
setundef -one
proc
opt
flatten
rename -top gold
design -stash gold

# MUTATED COPY
read_slang --top lam_sfilt -G SETS=64 gate/lam_pkg.sv proofs/lam_ram_1r1w_box.sv gate/slice/lam_sfilt.sv
setundef -one
proc
opt
flatten
rename -top gate
design -stash gate

# RAM PORTS
# The filter RAMs stay black boxes. The two copies of each RAM are merged
# into one, and its inputs must be proven equal.
read_verilog -sv -lib proofs/lam_ram_1r1w_box.sv

# EQUIVALENCE
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
async2sync
equiv_make gold gate equiv
hierarchy -top equiv

# QUEUE BOUND
# Each write queue holds at most three writes, so bit 2 of its count is
# never set. These cells are proven by induction with the others.
cd equiv
equiv_add 1'b0 queue_count_q_gold[2]
equiv_add 1'b0 queue_count_q_gold[5]
equiv_add 1'b0 queue_count_q_gold[8]
equiv_add 1'b0 queue_count_q_gold[11]
equiv_add 1'b0 queue_count_q_gold[14]
equiv_add 1'b0 queue_count_q_gold[17]
equiv_add 1'b0 queue_count_q_gold[20]
equiv_add 1'b0 queue_count_q_gold[23]
cd ..

# The induction has no model of a black box, so it leaves the RAMs out and
# takes their read data as free.
equiv_simple
equiv_induct equiv/* equiv/t:lam_ram_1r1w %d
equiv_status -assert
