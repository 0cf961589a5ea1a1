[options]
mode prove
depth 3
timeout 300

[engines]
smtbmc yices

[script]
read_slang --ignore-assertions dnd_pkg.sv dnd_fifo.sv dnd_ranked_list.sv dnd_kes.sv dnd_chien_forney.sv dnd_engine.sv dnd_secded_encode.sv dnd_secded_check.sv dnd_corrector.sv dnd_pass_scheduler.sv dnd_formal_pass_time_dut.sv --top dnd_formal_pass_time_dut
read_slang dnd_pkg.sv dnd_formal_deadline.sv dnd_formal_pass_time.sv dnd_formal_wait_model.sv dnd_formal_wait_link.sv dnd_formal_wait_budget.sv --top dnd_formal_wait_budget
prep -top dnd_formal_wait_budget
chformal -remove c:u_pass_time.a_done_by_deadline c:u_pass_time.a_credit_follows_waits c:u_pass_time.a_credit_covers_dones
chformal -assert2assume c:u_pass_time.a_* c:u_pass_time.a_wait_within_budget %d
flatten
connect -set u_link.state_i u_pass_time.state
connect -set u_link.pass_i u_pass_time.pass
connect -set u_link.first_job_ready_i u_pass_time.first_job_ready
connect -set u_link.job_valid_i u_pass_time.u_dut.job_valid
connect -set u_link.job_ready_i u_pass_time.u_dut.job_ready
connect -set u_link.job_i u_pass_time.u_dut.job
connect -set u_link.read_pending_i u_pass_time.u_dut.u_scheduler.read_pending_q
connect -set u_link.issue_index_i u_pass_time.u_dut.u_scheduler.issue_index_q
connect -set u_link.result_valid_i u_pass_time.result_valid
connect -set u_link.result_row_i u_pass_time.result_row
connect -set u_link.result_ready_i u_pass_time.corrector_ready
connect -set u_link.window_left_i u_pass_time.window_left_q
connect -set u_link.accepted_i u_pass_time.accepted
connect -set u_link.waited_i u_pass_time.waited_q
connect -set u_link.offered_i u_pass_time.offered_q
connect -set u_link.since_offer_i u_pass_time.since_offer_q
cutpoint w:u_pass_time.u_dut.u_scheduler.fire
cutpoint w:u_pass_time.u_dut.u_corrector.done_valid_o w:u_pass_time.u_dut.u_corrector.done_o w:u_pass_time.u_dut.u_corrector.idle_o
cutpoint w:u_pass_time.u_dut.u_engine.u_kes.evaluator_q w:u_pass_time.u_dut.u_engine.u_kes.evaluator_shadow_q w:u_pass_time.u_dut.u_engine.u_kes.locator_poly_q w:u_pass_time.u_dut.u_engine.u_kes.locator_shadow_q
cutpoint w:u_pass_time.u_dut.u_engine.u_kes.evaluator_d w:u_pass_time.u_dut.u_engine.u_kes.evaluator_shadow_d w:u_pass_time.u_dut.u_engine.u_kes.locator_poly_d w:u_pass_time.u_dut.u_engine.u_kes.locator_shadow_d
cutpoint w:u_pass_time.u_dut.u_engine.u_kes.gamma_q w:u_pass_time.u_dut.u_engine.u_kes.length_q w:u_pass_time.u_dut.u_engine.u_kes.length_d w:u_pass_time.u_dut.u_engine.u_kes.locator_q w:u_pass_time.u_dut.u_engine.u_kes.exponents_q
cutpoint w:u_pass_time.u_dut.u_engine.u_chien_forney.even_d w:u_pass_time.u_dut.u_engine.u_chien_forney.odd_d w:u_pass_time.u_dut.u_engine.u_chien_forney.omega_value_d
cutpoint w:u_pass_time.u_dut.u_engine.u_chien_forney.root_q w:u_pass_time.u_dut.u_engine.u_chien_forney.fix_value_q w:u_pass_time.u_dut.u_engine.u_chien_forney.fix_pos_q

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
dnd_formal_wait_model.sv
dnd_formal_wait_link.sv
dnd_formal_wait_budget.sv
