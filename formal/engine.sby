[options]
mode prove
depth 8
timeout 300

[engines]
abc pdr

[script]
read_slang --ignore-assertions dnd_pkg.sv dnd_fifo.sv dnd_kes.sv dnd_chien_forney.sv dnd_engine.sv dnd_formal_engine_dut.sv --top dnd_formal_engine_dut
read_slang dnd_pkg.sv dnd_formal_engine.sv --top dnd_formal_engine
prep -top dnd_formal_engine
flatten
cutpoint w:u_dut.u_engine.u_kes.evaluator_q w:u_dut.u_engine.u_kes.evaluator_shadow_q w:u_dut.u_engine.u_kes.locator_poly_q w:u_dut.u_engine.u_kes.locator_shadow_q
cutpoint w:u_dut.u_engine.u_kes.evaluator_d w:u_dut.u_engine.u_kes.evaluator_shadow_d w:u_dut.u_engine.u_kes.locator_poly_d w:u_dut.u_engine.u_kes.locator_shadow_d
cutpoint w:u_dut.u_engine.u_kes.gamma_q w:u_dut.u_engine.u_kes.length_q w:u_dut.u_engine.u_kes.length_d w:u_dut.u_engine.u_kes.locator_q w:u_dut.u_engine.u_kes.exponents_q
cutpoint w:u_dut.u_engine.u_chien_forney.even_d w:u_dut.u_engine.u_chien_forney.odd_d w:u_dut.u_engine.u_chien_forney.omega_value_d
cutpoint w:u_dut.u_engine.u_chien_forney.root_q w:u_dut.u_engine.u_chien_forney.fix_value_q w:u_dut.u_engine.u_chien_forney.fix_pos_q

[files]
../rtl/dnd_pkg.sv
../rtl/dnd_gf_tables.svh
../rtl/dnd_fifo.sv
../rtl/dnd_kes.sv
../rtl/dnd_chien_forney.sv
../rtl/dnd_engine.sv
dnd_formal_engine_dut.sv
dnd_formal_engine.sv
