rtl/dnd_ranked_list.sv
dv/ranked_list/tb_ranked_list.sv
