[options]
mode prove
depth 24
timeout 300

[engines]
abc pdr

[script]
read_slang --ignore-assertions dnd_pkg.sv dnd_secded_encode.sv dnd_secded_check.sv dnd_corrector.sv dnd_formal_corrector_dut.sv --top dnd_formal_corrector_dut
read_slang dnd_pkg.sv dnd_formal_corrector.sv --top dnd_formal_corrector
prep -top dnd_formal_corrector
flatten

[files]
../rtl/dnd_pkg.sv
../rtl/dnd_gf_tables.svh
../rtl/dnd_secded_encode.sv
../rtl/dnd_secded_check.sv
../rtl/dnd_corrector.sv
dnd_formal_corrector_dut.sv
dnd_formal_corrector.sv
