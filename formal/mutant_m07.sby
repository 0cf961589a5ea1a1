[options]
mode prove
depth 3
timeout 300

[engines]
smtbmc yices

[script]
read_slang --ignore-assertions dnd_pkg.sv dnd_ingest_pkg.sv dnd_ingest_framer.sv dnd_ingest_framer_mutant.sv dnd_formal_framer_miter_dut.sv --top dnd_formal_framer_miter_dut
read_slang dnd_pkg.sv dnd_ingest_pkg.sv dnd_formal_framer_miter.sv --top dnd_formal_framer_miter
prep -top dnd_formal_framer_miter

[files]
../rtl/dnd_pkg.sv
../rtl/dnd_gf_tables.svh
../rtl/dnd_ingest_pkg.sv
../rtl/dnd_ingest_framer.sv
../rtl/dnd_ingest_framer_mutant.sv
dnd_formal_framer_miter_dut.sv
dnd_formal_framer_miter.sv
