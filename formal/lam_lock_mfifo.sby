[tasks]
prove_two_ports prove two_ports
prove_four_ports prove four_ports
prove_free_list prove free_list
cover_two_ports cover two_ports
cover_four_ports cover four_ports
cover_free_list cover free_list

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
two_ports: read_slang --top lam_lock_mfifo_formal -G WIDTH=3 -G DEPTH=8 -G PORTS=2 lam_lock_mfifo.sv lam_lock_mfifo_formal.sv
four_ports: read_slang --top lam_lock_mfifo_formal -G WIDTH=3 -G DEPTH=8 -G PORTS=4 lam_lock_mfifo.sv lam_lock_mfifo_formal.sv
free_list: read_slang --top lam_lock_mfifo_formal -G WIDTH=3 -G DEPTH=8 -G PORTS=2 -G INIT_INDEX=1 lam_lock_mfifo.sv lam_lock_mfifo_formal.sv
prep -top lam_lock_mfifo_formal

[files]
rtl/slice/lam_lock_mfifo.sv
formal/lam_lock_mfifo_formal.sv
