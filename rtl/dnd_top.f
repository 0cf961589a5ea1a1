+incdir+rtl
rtl/dnd_pkg.sv
rtl/dnd_ingest_pkg.sv
rtl/dnd_regs_pkg.sv
rtl/dnd_fakeram.sv
rtl/dnd_fakeregfile.sv
rtl/dnd_ram_1rw.sv
rtl/dnd_ram_1r1w.sv
rtl/dnd_sync.sv
rtl/dnd_reset_sync.sv
rtl/dnd_fifo.sv
rtl/dnd_ranked_list.sv
rtl/dnd_secded_encode.sv
rtl/dnd_secded_check.sv
rtl/dnd_buffer_pool.sv
rtl/dnd_syndrome_store.sv
rtl/dnd_kes.sv
rtl/dnd_chien_forney.sv
rtl/dnd_engine.sv
rtl/dnd_ingest_header.sv
rtl/dnd_ingest_admission.sv
rtl/dnd_ingest_framer.sv
rtl/dnd_ingest_row_syndrome.sv
rtl/dnd_ingest_first_pass.sv
rtl/dnd_ingest_row_fifo.sv
rtl/dnd_ingest_writer.sv
rtl/dnd_ingest_col_accum.sv
rtl/dnd_ingest_lost_walker.sv
rtl/dnd_ingest_tally.sv
rtl/dnd_ingest.sv
rtl/dnd_corrector.sv
rtl/dnd_pass_scheduler.sv
rtl/dnd_dma_skid.sv
rtl/dnd_dma_queue.sv
rtl/dnd_dma_ring.sv
rtl/dnd_dma_fetch.sv
rtl/dnd_dma_packer.sv
rtl/dnd_dma_writer.sv
rtl/dnd_dma.sv
rtl/dnd_timebase.sv
rtl/dnd_stats.sv
rtl/dnd_regs_config.sv
rtl/dnd_regs_decode.sv
rtl/dnd_regs_read.sv
rtl/dnd_regs.sv
rtl/dnd_top.sv
