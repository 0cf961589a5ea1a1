[options]
mode prove
depth 3
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang --ignore-assertions dnd_pkg.sv dnd_fifo.sv dnd_secded_encode.sv dnd_secded_check.sv dnd_dma_queue.sv dnd_dma_ring.sv dnd_dma_fetch.sv dnd_dma_packer.sv dnd_dma_writer.sv dnd_dma_skid.sv dnd_dma.sv dnd_formal_dma_dut.sv --top dnd_formal_dma_dut
read_slang dnd_pkg.sv dnd_formal_dma.sv --top dnd_formal_dma
prep -top dnd_formal_dma

[files]
../rtl/dnd_pkg.sv
../rtl/dnd_gf_tables.svh
../rtl/dnd_fifo.sv
../rtl/dnd_secded_encode.sv
../rtl/dnd_secded_check.sv
../rtl/dnd_dma_queue.sv
../rtl/dnd_dma_ring.sv
../rtl/dnd_dma_fetch.sv
../rtl/dnd_dma_packer.sv
../rtl/dnd_dma_writer.sv
../rtl/dnd_dma_skid.sv
../rtl/dnd_dma.sv
dnd_formal_dma_dut.sv
dnd_formal_dma.sv
