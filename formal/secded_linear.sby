[options]
mode prove
depth 1
timeout 300

[engines]
abc pdr

[script]
read_slang --ignore-assertions dnd_pkg.sv dnd_secded_encode.sv dnd_secded_check.sv --top dnd_secded_encode --top dnd_secded_check
read_slang dnd_pkg.sv tb_word_code_pkg.sv dnd_formal_secded_double.sv --top dnd_formal_secded_linear
prep -top dnd_formal_secded_linear

[files]
../rtl/dnd_pkg.sv
../rtl/dnd_gf_tables.svh
../rtl/dnd_secded_encode.sv
../rtl/dnd_secded_check.sv
../dv/common/tb_word_code_pkg.sv
../dv/secded/tb_secded_properties.svh
dnd_formal_secded_double.sv
