+incdir+rtl
rtl/dnd_pkg.sv
rtl/dnd_fifo.sv
rtl/dnd_kes.sv
rtl/dnd_chien_forney.sv
rtl/dnd_engine.sv
dv/engine/tb_engine.sv
