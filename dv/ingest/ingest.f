+incdir+rtl
rtl/dnd_pkg.sv
rtl/dnd_ingest_pkg.sv
rtl/dnd_fifo.sv
rtl/dnd_ranked_list.sv
rtl/dnd_fakeregfile.sv
rtl/dnd_ram_1r1w.sv
rtl/dnd_ingest_header.sv
rtl/dnd_ingest_admission.sv
rtl/dnd_ingest_framer.sv
rtl/dnd_ingest_row_syndrome.sv
rtl/dnd_ingest_first_pass.sv
rtl/dnd_ingest_row_fifo.sv
rtl/dnd_ingest_col_accum.sv
rtl/dnd_secded_encode.sv
rtl/dnd_ingest_writer.sv
rtl/dnd_ingest_lost_walker.sv
rtl/dnd_ingest_tally.sv
rtl/dnd_ingest.sv
dv/common/tb_word_code_pkg.sv
dv/ingest/tb_ingest.sv
