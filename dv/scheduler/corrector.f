rtl/dnd_pkg.sv
rtl/dnd_corrector.sv
dv/scheduler/tb_corrector.sv
