+incdir+rtl
+incdir+dv/top
rtl/dnd_pkg.sv
rtl/dnd_fakeram.sv
rtl/dnd_fakeregfile.sv
dv/gates/gate_macros.sv
dv/top/tb_top_pkg.sv
dv/top/tb_demod.sv
dv/top/tb_axi_memory.sv
dv/top/tb_apb_driver.sv
dv/top/tb_top.sv
