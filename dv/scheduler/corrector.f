rtl/dnd_pkg.sv
rtl/dnd_secded_encode.sv
rtl/dnd_secded_check.sv
rtl/dnd_corrector.sv
dv/common/tb_word_code_pkg.sv
dv/scheduler/tb_corrector.sv
