[options]
mode prove
depth 3
timeout 300

[engines]
smtbmc yices

[script]
read_slang --ignore-assertions dnd_pkg.sv dnd_fifo.sv dnd_ranked_list.sv dnd_kes.sv dnd_chien_forney.sv dnd_engine.sv dnd_secded_encode.sv dnd_secded_check.sv dnd_corrector.sv dnd_pass_scheduler.sv dnd_formal_pass_time_dut.sv --top dnd_formal_pass_time_dut
read_slang dnd_pkg.sv dnd_formal_deadline.sv dnd_formal_pass_time.sv --top dnd_formal_pass_time
prep -top dnd_formal_pass_time
chformal -assert2assume c:a_* c:a_done_by_deadline c:a_credit_follows_waits c:a_credit_covers_dones %u %u %d
flatten
cutpoint w:u_dut.u_scheduler.fire
cutpoint w:u_dut.u_corrector.done_valid_o w:u_dut.u_corrector.done_o w:u_dut.u_corrector.idle_o
cutpoint w:u_dut.u_engine.u_kes.evaluator_q w:u_dut.u_engine.u_kes.evaluator_shadow_q w:u_dut.u_engine.u_kes.locator_poly_q w:u_dut.u_engine.u_kes.locator_shadow_q
cutpoint w:u_dut.u_engine.u_kes.evaluator_d w:u_dut.u_engine.u_kes.evaluator_shadow_d w:u_dut.u_engine.u_kes.locator_poly_d w:u_dut.u_engine.u_kes.locator_shadow_d
cutpoint w:u_dut.u_engine.u_kes.gamma_q w:u_dut.u_engine.u_kes.length_q w:u_dut.u_engine.u_kes.length_d w:u_dut.u_engine.u_kes.locator_q w:u_dut.u_engine.u_kes.exponents_q
cutpoint w:u_dut.u_engine.u_chien_forney.even_d w:u_dut.u_engine.u_chien_forney.odd_d w:u_dut.u_engine.u_chien_forney.omega_value_d
cutpoint w:u_dut.u_engine.u_chien_forney.root_q w:u_dut.u_engine.u_chien_forney.fix_value_q w:u_dut.u_engine.u_chien_forney.fix_pos_q

[files]
../rtl/dnd_pkg.sv
../rtl/dnd_gf_tables.svh
../rtl/dnd_fifo.sv
../rtl/dnd_ranked_list.sv
../rtl/dnd_kes.sv
../rtl/dnd_chien_forney.sv
../rtl/dnd_engine.sv
../rtl/dnd_secded_encode.sv
../rtl/dnd_secded_check.sv
../rtl/dnd_corrector.sv
../rtl/dnd_pass_scheduler.sv
dnd_formal_deadline.sv
dnd_formal_pass_time_dut.sv
dnd_formal_pass_time.sv
