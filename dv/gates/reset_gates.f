+incdir+rtl
rtl/dnd_pkg.sv
rtl/dnd_fakeram_256x128.sv
rtl/dnd_fakeram_256x32.sv
rtl/dnd_fakeregfile.sv
dv/gates/gate_macros.sv
dv/gates/tb_gate_reset.sv
