[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
read_slang --ignore-assertions dnd_ranked_list.sv dnd_formal_ranked_list_dut.sv --top dnd_formal_ranked_list_dut
read_slang dnd_formal_ranked_list.sv --top dnd_formal_ranked_list
prep -top dnd_formal_ranked_list

[files]
../rtl/dnd_ranked_list.sv
dnd_formal_ranked_list_dut.sv
dnd_formal_ranked_list.sv
