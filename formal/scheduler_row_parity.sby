[options]
mode prove
depth 3
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang --ignore-assertions dnd_pkg.sv dnd_ranked_list.sv dnd_pass_scheduler.sv dnd_formal_scheduler_dut.sv --top dnd_formal_scheduler_dut -G ROW_PARITY=8 -G COL_PARITY=4
read_slang dnd_pkg.sv dnd_formal_scheduler.sv --top dnd_formal_scheduler -G ROW_PARITY=8 -G COL_PARITY=4
prep -top dnd_formal_scheduler

[files]
../rtl/dnd_pkg.sv
../rtl/dnd_gf_tables.svh
../rtl/dnd_ranked_list.sv
../rtl/dnd_pass_scheduler.sv
dnd_formal_scheduler_dut.sv
dnd_formal_scheduler.sv
