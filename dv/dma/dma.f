+incdir+rtl
rtl/dnd_pkg.sv
rtl/dnd_fifo.sv
rtl/dnd_secded_encode.sv
rtl/dnd_secded_check.sv
rtl/dnd_dma_skid.sv
rtl/dnd_dma_queue.sv
rtl/dnd_dma_ring.sv
rtl/dnd_dma_fetch.sv
rtl/dnd_dma_packer.sv
rtl/dnd_dma_writer.sv
rtl/dnd_dma.sv
dv/common/tb_word_code_pkg.sv
dv/dma/tb_dma.sv
