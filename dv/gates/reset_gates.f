+incdir+rtl
rtl/dnd_pkg.sv
rtl/dnd_fakeram.sv
rtl/dnd_fakeregfile.sv
dv/gates/gate_macros.sv
dv/gates/tb_gate_reset.sv
