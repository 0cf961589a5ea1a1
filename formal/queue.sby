[options]
mode prove
depth 3
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang --ignore-assertions dnd_pkg.sv dnd_dma_queue.sv dnd_formal_queue_dut.sv --top dnd_formal_queue_dut
read_slang dnd_pkg.sv dnd_formal_queue.sv --top dnd_formal_queue
prep -top dnd_formal_queue
flatten
memory_map
opt_clean

[files]
../rtl/dnd_pkg.sv
../rtl/dnd_gf_tables.svh
../rtl/dnd_dma_queue.sv
dnd_formal_queue_dut.sv
dnd_formal_queue.sv
