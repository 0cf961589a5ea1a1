rtl/dnd_pkg.sv
rtl/dnd_fifo.sv
rtl/dnd_ranked_list.sv
rtl/dnd_kes.sv
rtl/dnd_chien_forney.sv
rtl/dnd_engine.sv
rtl/dnd_secded_encode.sv
rtl/dnd_secded_check.sv
rtl/dnd_corrector.sv
rtl/dnd_pass_scheduler.sv
dv/common/tb_word_code_pkg.sv
dv/scheduler/tb_scheduler.sv
