rtl/dnd_pkg.sv
rtl/dnd_secded_encode.sv
rtl/dnd_secded_check.sv
+incdir+dv/secded
dv/common/tb_word_code_pkg.sv
