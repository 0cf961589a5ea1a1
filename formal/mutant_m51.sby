[options]
mode prove
depth 3
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang --ignore-assertions --empty-blackboxes dnd_pkg.sv dnd_formal_macros.sv dnd_ingest_pkg.sv dnd_regs_pkg.sv dnd_fakeram.sv dnd_fakeregfile.sv dnd_ram_1rw.sv dnd_ram_1r1w.sv dnd_sync.sv dnd_reset_sync.sv dnd_fifo.sv dnd_ranked_list.sv dnd_secded_encode.sv dnd_secded_check.sv dnd_buffer_pool.sv dnd_syndrome_store.sv dnd_kes.sv dnd_chien_forney.sv dnd_engine.sv dnd_ingest_header.sv dnd_ingest_admission.sv dnd_ingest_framer.sv dnd_ingest_row_syndrome.sv dnd_ingest_first_pass.sv dnd_ingest_row_fifo.sv dnd_ingest_writer.sv dnd_ingest_col_accum.sv dnd_ingest_lost_walker.sv dnd_ingest_tally.sv dnd_ingest.sv dnd_corrector.sv dnd_pass_scheduler.sv dnd_dma_skid.sv dnd_dma_queue.sv dnd_dma_ring.sv dnd_dma_fetch.sv dnd_dma_packer.sv dnd_dma_writer.sv dnd_dma.sv dnd_timebase.sv dnd_stats.sv dnd_regs_config.sv dnd_regs_decode.sv dnd_regs_read.sv dnd_regs.sv dnd_top.sv dnd_dma_queue_mutant.sv dnd_formal_queue_tie_miter_dut.sv --top dnd_formal_queue_tie_miter_dut
read_slang dnd_pkg.sv dnd_formal_queue_tie_miter.sv --top dnd_formal_queue_tie_miter
prep -top dnd_formal_queue_tie_miter
# Drop the top level, of which only the tie-offs are read, before the memories are mapped
flatten
opt_clean
memory_map
opt_clean

[files]
../rtl/dnd_pkg.sv
../rtl/dnd_gf_tables.svh
../rtl/dnd_regs_map.svh
../rtl/dnd_ingest_pkg.sv
../rtl/dnd_regs_pkg.sv
../rtl/dnd_fakeram.sv
../rtl/dnd_fakeregfile.sv
../rtl/dnd_ram_1rw.sv
../rtl/dnd_ram_1r1w.sv
../rtl/dnd_sync.sv
../rtl/dnd_reset_sync.sv
../rtl/dnd_fifo.sv
../rtl/dnd_ranked_list.sv
../rtl/dnd_secded_encode.sv
../rtl/dnd_secded_check.sv
../rtl/dnd_buffer_pool.sv
../rtl/dnd_syndrome_store.sv
../rtl/dnd_kes.sv
../rtl/dnd_chien_forney.sv
../rtl/dnd_engine.sv
../rtl/dnd_ingest_header.sv
../rtl/dnd_ingest_admission.sv
../rtl/dnd_ingest_framer.sv
../rtl/dnd_ingest_row_syndrome.sv
../rtl/dnd_ingest_first_pass.sv
../rtl/dnd_ingest_row_fifo.sv
../rtl/dnd_ingest_writer.sv
../rtl/dnd_ingest_col_accum.sv
../rtl/dnd_ingest_lost_walker.sv
../rtl/dnd_ingest_tally.sv
../rtl/dnd_ingest.sv
../rtl/dnd_corrector.sv
../rtl/dnd_pass_scheduler.sv
../rtl/dnd_dma_skid.sv
../rtl/dnd_dma_queue.sv
../rtl/dnd_dma_ring.sv
../rtl/dnd_dma_fetch.sv
../rtl/dnd_dma_packer.sv
../rtl/dnd_dma_writer.sv
../rtl/dnd_dma.sv
../rtl/dnd_timebase.sv
../rtl/dnd_stats.sv
../rtl/dnd_regs_config.sv
../rtl/dnd_regs_decode.sv
../rtl/dnd_regs_read.sv
../rtl/dnd_regs.sv
../rtl/dnd_top.sv
../rtl/dnd_dma_queue_mutant.sv
dnd_formal_macros.sv
dnd_formal_queue_tie_miter_dut.sv
dnd_formal_queue_tie_miter.sv
