[options]
mode prove
depth 3
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang --ignore-assertions dnd_pkg.sv dnd_ingest_pkg.sv dnd_fifo.sv dnd_ranked_list.sv dnd_ram_1r1w.sv dnd_secded_encode.sv dnd_ingest_header.sv dnd_ingest_admission.sv dnd_ingest_framer.sv dnd_ingest_row_syndrome.sv dnd_ingest_first_pass.sv dnd_ingest_row_fifo.sv dnd_ingest_col_accum.sv dnd_ingest_writer.sv dnd_ingest_lost_walker.sv dnd_ingest_tally.sv dnd_ingest.sv dnd_ingest_mutant.sv dnd_formal_ingest_miter_dut.sv --top dnd_formal_ingest_miter_dut
read_slang dnd_pkg.sv dnd_formal_ingest_miter.sv --top dnd_formal_ingest_miter -G COMPARE_ENGINE=1
prep -top dnd_formal_ingest_miter
# Read the unused fourth entry of every three-bank lookup as zero in both copies
setundef -zero
# Map the lookup tables to logic, because a table kept as a memory has free contents in the induction
memory_map -rom-only

[files]
../rtl/dnd_pkg.sv
../rtl/dnd_gf_tables.svh
../rtl/dnd_ingest_pkg.sv
../rtl/dnd_fifo.sv
../rtl/dnd_ranked_list.sv
../rtl/dnd_ram_1r1w.sv
../rtl/dnd_secded_encode.sv
../rtl/dnd_ingest_header.sv
../rtl/dnd_ingest_admission.sv
../rtl/dnd_ingest_framer.sv
../rtl/dnd_ingest_row_syndrome.sv
../rtl/dnd_ingest_first_pass.sv
../rtl/dnd_ingest_row_fifo.sv
../rtl/dnd_ingest_col_accum.sv
../rtl/dnd_ingest_writer.sv
../rtl/dnd_ingest_lost_walker.sv
../rtl/dnd_ingest_tally.sv
../rtl/dnd_ingest.sv
../rtl/dnd_ingest_mutant.sv
dnd_formal_ingest_miter_dut.sv
dnd_formal_ingest_miter.sv
