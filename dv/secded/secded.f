rtl/dnd_pkg.sv
rtl/dnd_secded_encode.sv
rtl/dnd_secded_check.sv
dv/secded/tb_secded_pkg.sv
