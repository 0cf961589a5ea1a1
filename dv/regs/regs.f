-Irtl
rtl/dnd_pkg.sv
rtl/dnd_regs_pkg.sv
rtl/dnd_sync.sv
rtl/dnd_fakeregfile.sv
rtl/dnd_ram_1r1w.sv
rtl/dnd_timebase.sv
rtl/dnd_stats.sv
rtl/dnd_regs_config.sv
rtl/dnd_regs_decode.sv
rtl/dnd_regs_read.sv
rtl/dnd_regs.sv
rtl/dnd_dma_ring.sv
dv/regs/tb_regs.sv
