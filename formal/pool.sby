[options]
mode prove
depth 4
timeout 300

[engines]
smtbmc yices

[script]
read_slang --ignore-assertions --empty-blackboxes dnd_pkg.sv dnd_formal_macros.sv dnd_ram_1rw.sv dnd_buffer_pool.sv dnd_formal_pool_dut.sv --top dnd_formal_pool_dut
read_slang dnd_pkg.sv dnd_formal_pool.sv --top dnd_formal_pool
prep -top dnd_formal_pool

[files]
../rtl/dnd_pkg.sv
../rtl/dnd_gf_tables.svh
../rtl/dnd_ram_1rw.sv
../rtl/dnd_buffer_pool.sv
dnd_formal_macros.sv
dnd_formal_pool_dut.sv
dnd_formal_pool.sv
