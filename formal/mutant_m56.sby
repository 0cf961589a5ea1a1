[options]
mode prove
depth 2
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang --ignore-assertions dnd_ranked_list.sv dnd_ranked_list_mutant.sv dnd_formal_ranked_list_miter_dut.sv --top dnd_formal_ranked_list_miter_dut
read_slang dnd_formal_ranked_list_miter.sv --top dnd_formal_ranked_list_miter
prep -top dnd_formal_ranked_list_miter

[files]
../rtl/dnd_ranked_list.sv
../rtl/dnd_ranked_list_mutant.sv
dnd_formal_ranked_list_miter_dut.sv
dnd_formal_ranked_list_miter.sv
