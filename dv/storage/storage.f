rtl/dnd_pkg.sv
rtl/dnd_fakeram.sv
rtl/dnd_fakeregfile.sv
rtl/dnd_ram_1rw.sv
rtl/dnd_ram_1r1w.sv
rtl/dnd_sync.sv
rtl/dnd_reset_sync.sv
rtl/dnd_fifo.sv
rtl/dnd_buffer_pool.sv
rtl/dnd_syndrome_store.sv
