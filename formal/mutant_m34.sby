[options]
mode prove
depth 3
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang --ignore-assertions dnd_pkg.sv dnd_ranked_list.sv dnd_pass_scheduler.sv dnd_pass_scheduler_mutant.sv dnd_formal_scheduler_miter_dut.sv --top dnd_formal_scheduler_miter_dut
read_slang dnd_pkg.sv dnd_formal_scheduler_miter.sv --top dnd_formal_scheduler_miter
prep -top dnd_formal_scheduler_miter

[files]
../rtl/dnd_pkg.sv
../rtl/dnd_gf_tables.svh
../rtl/dnd_ranked_list.sv
../rtl/dnd_pass_scheduler.sv
../rtl/dnd_pass_scheduler_mutant.sv
dnd_formal_scheduler_miter_dut.sv
dnd_formal_scheduler_miter.sv
