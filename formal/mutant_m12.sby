[options]
mode prove
depth 3
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang --ignore-assertions dnd_pkg.sv dnd_ingest_pkg.sv dnd_secded_encode.sv dnd_ingest_writer.sv dnd_ingest_writer_mutant.sv dnd_formal_writer_miter_dut.sv --top dnd_formal_writer_miter_dut
read_slang dnd_pkg.sv dnd_ingest_pkg.sv dnd_formal_writer_miter.sv --top dnd_formal_writer_miter
prep -top dnd_formal_writer_miter
# Read the unused fourth entry of every three-bank lookup as zero in both copies
setundef -zero

[files]
../rtl/dnd_pkg.sv
../rtl/dnd_gf_tables.svh
../rtl/dnd_ingest_pkg.sv
../rtl/dnd_secded_encode.sv
../rtl/dnd_ingest_writer.sv
../rtl/dnd_ingest_writer_mutant.sv
dnd_formal_writer_miter_dut.sv
dnd_formal_writer_miter.sv
