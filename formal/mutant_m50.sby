[options]
mode prove
depth 3
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang --ignore-assertions dnd_pkg.sv dnd_ram_1r1w.sv dnd_fakeregfile.sv dnd_syndrome_store.sv dnd_syndrome_store_mutant.sv dnd_formal_store_miter_dut.sv --top dnd_formal_store_miter_dut
read_slang dnd_pkg.sv dnd_formal_store_miter.sv --top dnd_formal_store_miter
prep -top dnd_formal_store_miter
memory_map

[files]
../rtl/dnd_pkg.sv
../rtl/dnd_gf_tables.svh
../rtl/dnd_ram_1r1w.sv
../rtl/dnd_fakeregfile.sv
../rtl/dnd_syndrome_store.sv
../rtl/dnd_syndrome_store_mutant.sv
dnd_formal_store_miter_dut.sv
dnd_formal_store_miter.sv
