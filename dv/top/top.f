-f rtl/dnd_top.f
+incdir+dv/top
dv/common/tb_word_code_pkg.sv
dv/top/tb_top_pkg.sv
dv/top/tb_demod.sv
dv/top/tb_axi_memory.sv
dv/top/tb_apb_driver.sv
dv/top/tb_invariants.sv
dv/top/tb_top.sv
