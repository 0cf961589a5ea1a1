[options]
mode prove
depth 3
timeout 300

[engines]
smtbmc yices

[script]
read_slang --ignore-assertions dnd_pkg.sv dnd_ranked_list.sv dnd_pass_scheduler.sv dnd_formal_bound_dut.sv --top dnd_formal_bound_dut
read_slang dnd_pkg.sv dnd_formal_deadline.sv dnd_formal_bound.sv --top dnd_formal_bound
prep -top dnd_formal_bound

[files]
../rtl/dnd_pkg.sv
../rtl/dnd_gf_tables.svh
../rtl/dnd_ranked_list.sv
../rtl/dnd_pass_scheduler.sv
dnd_formal_deadline.sv
dnd_formal_bound_dut.sv
dnd_formal_bound.sv
