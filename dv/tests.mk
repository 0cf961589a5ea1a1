# Test targets: build-NAME compiles, run-NAME runs, test-NAME does both

# Verilator testbench: name, top module, file list, other sources, compile options, run options,
# then optionally more testbench seeds and the runs that an assertion must stop. Each run writes a
# coverage file named after the test, and a run at a further seed one named after its seed too.
define VL_TEST
.PHONY: build-$(1) run-$(1) test-$(1)
build-$(1):
	@mkdir -p $$(BUILD_DIR)/test
	@rm -f $$(BUILD_DIR)/test/$(1)/sim
	@echo "[build] $(1)"
	{ $$(VL_SIM) -f $(3) $(4) $(5) --top-module $(2) -Mdir $$(BUILD_DIR)/test/$(1) -o sim \
	  && $$(PYTHON) scripts/cold_classes.py $$(BUILD_DIR)/test/$(1)/V$(2)_classes.mk \
	  && $$(MAKE) $$(VL_MAKE_ARGS) -C $$(BUILD_DIR)/test/$(1) -f V$(2).mk; } > $$(BUILD_DIR)/test/$(1).build.log 2>&1 \
	  || { tail -40 $$(BUILD_DIR)/test/$(1).build.log; exit 1; }
run-$(1):
	@echo "[run] $(1)"
	@mkdir -p $$(COVERAGE_DATA)
	$$(BUILD_DIR)/test/$(1)/sim $$(VL_RUN_ARGS) +verilator+coverage+file+$$(COVERAGE_DATA)/$(1).dat $(6)
	@for seed in $(7); do \
	  echo "[run] $(1), seed $$$$seed"; \
	  $$(BUILD_DIR)/test/$(1)/sim $$(VL_RUN_ARGS) +verilator+coverage+file+$$(COVERAGE_DATA)/$(1)_$$$$seed.dat \
	    +seed=$$$$seed || exit 1; \
	done
test-$(1): build-$(1)
	@$$(MAKE) --no-print-directory run-$(1) $(8)
endef

# Run of a built testbench that the named assertion must stop: name, build, run options, assertion.
# It writes no coverage file.
define VL_FAIL
.PHONY: run-$(1)
run-$(1):
	@echo "[run] $(1), expecting $(4)"
	@if $$(BUILD_DIR)/test/$(2)/sim $$(VL_RUN_ARGS) $(3) \
	  > $$(BUILD_DIR)/test/$(1).log 2>&1; then \
	  echo "[run] $(1) FAILED: the run ended without an error"; exit 1; \
	elif grep -q "Assertion failed.*$(4)" $$(BUILD_DIR)/test/$(1).log; then \
	  echo "[run] $(1) stopped by $(4)"; \
	else \
	  tail -5 $$(BUILD_DIR)/test/$(1).log; echo "[run] $(1) FAILED: $(4) did not fire"; exit 1; \
	fi
endef

CODEC_C := dv/model/dnd_codec.c

# Ingest: the default build and a one-engine build, each with runs of the engine choice cases and the
# confidence-weighted erasure cases
define INGEST_ENGINE_CASES
.PHONY: run-$(1)_engine_cases
run-$(1)_engine_cases:
	@echo "[run] $(1), engine choice cases"
	@mkdir -p $$(COVERAGE_DATA)
	$$(BUILD_DIR)/test/$(1)/sim $$(VL_RUN_ARGS) +verilator+coverage+file+$$(COVERAGE_DATA)/$(1)_engine_cases.dat \
	  +seed=$$(SEED) +engine_cases
.PHONY: run-$(1)_weighted_cases
run-$(1)_weighted_cases:
	@echo "[run] $(1), confidence-weighted erasure cases"
	@mkdir -p $$(COVERAGE_DATA)
	$$(BUILD_DIR)/test/$(1)/sim $$(VL_RUN_ARGS) +verilator+coverage+file+$$(COVERAGE_DATA)/$(1)_weighted_cases.dat \
	  +seed=$$(SEED) +weighted_cases
endef
$(eval $(call VL_TEST,ingest,tb_ingest,dv/ingest/ingest.f,dv/ingest/ingest_ref.c $(CODEC_C),,+seed=$(SEED),,run-ingest_engine_cases run-ingest_weighted_cases))
$(eval $(call VL_TEST,ingest_one_engine,tb_ingest,dv/ingest/ingest.f,dv/ingest/ingest_ref.c $(CODEC_C),-GENGINES=1,+seed=$(SEED),,run-ingest_one_engine_engine_cases run-ingest_one_engine_weighted_cases))
$(foreach name,ingest ingest_one_engine,$(eval $(call INGEST_ENGINE_CASES,$(name))))

# Framing rules of the ingest reference against every single fault
.PHONY: test-framing_sweep
test-framing_sweep:
	@mkdir -p $(BUILD_DIR)/test
	@echo "[build] framing sweep"
	$(CC) -std=c11 -O1 -Wall -Wextra -Idv/model -o $(BUILD_DIR)/test/framing_sweep dv/ingest/framing_sweep.c dv/model/dnd_model.c $(CODEC_C)
	$(BUILD_DIR)/test/framing_sweep $(SEED)

# The same rules with 1 to 181 stray bytes ahead of the row 0 mark
.PHONY: test-framing_sweep_stray
test-framing_sweep_stray:
	@mkdir -p $(BUILD_DIR)/test
	@echo "[build] framing sweep, stray bytes"
	$(CC) -std=c11 -O1 -Wall -Wextra -Idv/model -o $(BUILD_DIR)/test/framing_sweep_stray dv/ingest/framing_sweep.c dv/model/dnd_model.c $(CODEC_C)
	$(BUILD_DIR)/test/framing_sweep_stray $(SEED) stray

# Registers with two engines, and with one, where a commit takes at most six passes
$(eval $(call VL_TEST,regs,tb_regs,dv/regs/regs.f,dv/regs/regs_dpi.c,-CFLAGS -I$(CURDIR)/sw,+seed=$(SEED)))
$(eval $(call VL_TEST,regs_one_engine,tb_regs,dv/regs/regs.f,dv/regs/regs_dpi.c,-CFLAGS -I$(CURDIR)/sw -GENGINES=1,+seed=$(SEED)))
$(eval $(call VL_TEST,dma_dvd_128,tb_dma,dv/dma/dma.f,,-GGEOMETRY=0 -GAXI_DATA_WIDTH=128,+seed=$(SEED)))
$(eval $(call VL_TEST,dma_dvd_256,tb_dma,dv/dma/dma.f,,-GGEOMETRY=0 -GAXI_DATA_WIDTH=256,+seed=$(SEED)))
$(eval $(call VL_TEST,dma_small_64,tb_dma,dv/dma/dma.f,,-GGEOMETRY=1 -GAXI_DATA_WIDTH=64,+seed=$(SEED)))

# Reference codec against the reedsolo package
.PHONY: test-codec
test-codec:
	$(PYTHON) dv/scripts/check_codec.py
$(foreach lanes,4 8 16,$(eval $(call VL_TEST,engine_p$(lanes),tb_engine,dv/engine/engine.f,dv/engine/engine_dpi.c $(CODEC_C),-GCHIEN_LANES=$(lanes),+seed=$(SEED))))

# Storage: the pool and the store, each also with one engine, the store at both geometries, and the memory
# parts
STORAGE_F := dv/storage/storage.f
STORAGE_TESTS := storage_pool storage_pool_one_engine storage_store storage_store_small storage_store_one_engine \
	storage_parts

# Illegal ownership actions of the pool and the assertion that must stop each
STORAGE_ILLEGAL := alloc_clearing:a_alloc_free fill_done_free:a_fill_done_filling \
	ingest_free:a_ingest_owner drain_done_free:a_drain_done_draining dma_clearing:a_dma_owner \
	corr_wrong_engine:a_corr_engine
STORAGE_ILLEGAL_RUNS := $(foreach case,$(STORAGE_ILLEGAL),run-storage_illegal_$(firstword $(subst :, ,$(case))))

$(eval $(call VL_TEST,storage_pool,tb_buffer_pool,$(STORAGE_F),dv/storage/tb_buffer_pool.sv,,+seed=1,3,$(STORAGE_ILLEGAL_RUNS)))
$(eval $(call VL_TEST,storage_pool_one_engine,tb_buffer_pool,$(STORAGE_F),dv/storage/tb_buffer_pool.sv,-GENGINES=1,+seed=2))
$(eval $(call VL_TEST,storage_store,tb_syndrome_store,$(STORAGE_F),dv/storage/tb_syndrome_store.sv,,+seed=1,7))
$(eval $(call VL_TEST,storage_store_small,tb_syndrome_store,$(STORAGE_F),dv/storage/tb_syndrome_store.sv,-GSMALL=1,+seed=3))
$(eval $(call VL_TEST,storage_store_one_engine,tb_syndrome_store,$(STORAGE_F),dv/storage/tb_syndrome_store.sv,-GENGINES=1,+seed=5))
$(eval $(call VL_TEST,storage_parts,tb_storage_parts,$(STORAGE_F),dv/storage/tb_storage_parts.sv,,+seed=1,5))
$(foreach case,$(STORAGE_ILLEGAL),$(eval $(call VL_FAIL,storage_illegal_$(firstword $(subst :, ,$(case))),storage_pool,+seed=1 +illegal=$(firstword $(subst :, ,$(case))),$(lastword $(subst :, ,$(case))))))

# Every storage test in one target
.PHONY: build-storage run-storage test-storage
build-storage: $(addprefix build-,$(STORAGE_TESTS))
run-storage:
	@$(MAKE) --no-print-directory $(addprefix run-,$(STORAGE_TESTS)) $(STORAGE_ILLEGAL_RUNS)
test-storage: build-storage
	@$(MAKE) --no-print-directory run-storage

# Buffer word code: check bits against the reference, every single and double flip of ten words
$(eval $(call VL_TEST,secded,tb_secded,dv/secded/secded.f,dv/secded/tb_secded.sv,,+seed=$(SEED)))

# Ranked list at the row-list, failed-row and a small size, each on three fixed seeds
RANKED_LIST_F := dv/ranked_list/ranked_list.f
$(eval $(call VL_TEST,ranked_list_row,tb_ranked_list,$(RANKED_LIST_F),,-GDEPTH=10 -GKEY_W=4 -GVALUE_W=8,+seed=1,2 3))
$(eval $(call VL_TEST,ranked_list_failed_rows,tb_ranked_list,$(RANKED_LIST_F),,-GDEPTH=16 -GKEY_W=12 -GVALUE_W=8,+seed=1,2 3))
$(eval $(call VL_TEST,ranked_list_small,tb_ranked_list,$(RANKED_LIST_F),,-GDEPTH=4 -GKEY_W=4 -GVALUE_W=5,+seed=1,2 3))

MODEL_C := dv/model/dnd_model.c $(CODEC_C)
$(eval $(call VL_TEST,corrector,tb_corrector,dv/scheduler/corrector.f,,,))
$(foreach lanes,4 8 16,$(eval $(call VL_TEST,scheduler_p$(lanes),tb_scheduler,dv/scheduler/scheduler.f,dv/scheduler/scheduler_ref.c $(MODEL_C),-GCHIEN_LANES=$(lanes),)))
SCHEDULER_SWEEP_ARGS := +sweep=1 +sweep_passes=4 +sweep_long=13
$(eval $(call VL_TEST,scheduler_sweep,tb_scheduler,dv/scheduler/scheduler.f,dv/scheduler/scheduler_ref.c $(MODEL_C),,$(SCHEDULER_SWEEP_ARGS)))
# Engine 1's scheduler, with an engine built without the pass-1 port
$(eval $(call VL_TEST,scheduler_engine1,tb_scheduler,dv/scheduler/scheduler.f,dv/scheduler/scheduler_ref.c $(MODEL_C),-GENGINE=1,))
# A build with more row than column parity, whose row passes take more failed columns than COL_PARITY
$(eval $(call VL_TEST,scheduler_more_failed_columns_than_column_parity,tb_scheduler,dv/scheduler/scheduler.f,dv/scheduler/scheduler_ref.c $(MODEL_C),-GROWS=24 -GCOLS=20 -GROW_PARITY=8 -GCOL_PARITY=4 -GCHIEN_LANES=4,+columns_past_col_parity))

# Top level: one build, one run per test
TOP_RUNS := smoke errors throughput latency header_pairing enable_mid_traffic syndrome_bank_handover \
	engine_busy_truncated_block throughput_three_passes bitmaps_of_delivered_block start_phase_sweep \
	lost_row_meets_row_result fixes_sharing_buffer_word parity_rows_and_columns truncated_block lost_tlast_headers \
	ring_change slipped_bytes_and_marks write_error ring_full no_buffer queue_full irq missing_header tvalid_pause \
	zero_lost_rows short_row commit_refused raw_boundary reset reset_busy first_cycle sync

# Framing faults and ring changes
TOP_RUNS_FRAMING_RINGS := false_marks_early_in_row false_marks_late_in_row one_short_row two_ring_changes_slow_clear \
	two_ring_changes_early_clear ring_change_idle_streams ring_change_without_slots ring_change_back_before_capture \
	short_row_then_failed_last_row tlast_mark_truncated_block stray_bytes_before_row_0 cut_row_then_false_mark
TOP_RUNS += $(TOP_RUNS_FRAMING_RINGS)

# Commits at block boundaries, ring changes after a refused drop record and the end of a block
TOP_RUNS_BOUNDARY := commit_back_to_back commit_one_beat_block commit_in_last_beat ring_change_after_refused_drop \
	mark_on_last_beat false_mark_in_last_row one_beat_over_length mark_past_last_row false_mark_before_inserted_byte \
	repeated_mark_with_inserted_byte
TOP_RUNS += $(TOP_RUNS_BOUNDARY)

# Corner cases of the requirements
TOP_RUNS_CORNER := row_10_erasures row_11_erasures col_2e_f_16 col_2e_f_17 lost_row_third_pass parity_errors \
	shortened_root 17_failed_rows reset_mid_block stream_without_ring raw_block_with_lost_rows
TOP_RUNS += $(TOP_RUNS_CORNER)

# Rules of the interface specification that no other test checks
TOP_RUNS_RULES := interrupt_cause_meets_its_clear commit_deferred_by_late_shadow_write \
	commit_merged_with_second_request commit_in_first_beat ring_change_meets_first_beat \
	statistics_window_past_eight_blocks ring_index_limits header_candidates_at_first_beat \
	register_access_refused raw_mode_at_block_boundaries partial_strobes_write_whole_word sync_held_through_reset \
	block_during_buffer_clear engine_busy_at_tlast_boundary consumer_write_meets_ring_full_check
TOP_RUNS += $(TOP_RUNS_RULES)

# Resets at random instants under traffic
TOP_RUNS_RESET := random_resets_under_traffic
TOP_RUNS += $(TOP_RUNS_RESET)

# Long runs, each at two fixed seeds
TOP_RUNS_LONG := long_b2b4 long_b2b4_seed2 long_b2b6 long_b2b6_seed2
TOP_SEED_long_b2b4 := 1
TOP_SEED_long_b2b4_seed2 := 2
TOP_TEST_long_b2b4_seed2 := long_b2b4
TOP_SEED_long_b2b6 := 1
TOP_SEED_long_b2b6_seed2 := 2
TOP_TEST_long_b2b6_seed2 := long_b2b6
TOP_RUNS += $(TOP_RUNS_LONG)

# Random framing faults and block lengths, each at two fixed seeds. Seed 3 of the block lengths drops an
# over-length block for want of a syndrome bank.
TOP_RUNS_RANDOM := random_single_framing_faults random_single_framing_faults_seed2 random_truncated_and_long_blocks \
	random_truncated_and_long_blocks_seed3
TOP_SEED_random_single_framing_faults := 1
TOP_SEED_random_single_framing_faults_seed2 := 2
TOP_TEST_random_single_framing_faults_seed2 := random_single_framing_faults
TOP_SEED_random_truncated_and_long_blocks := 1
TOP_SEED_random_truncated_and_long_blocks_seed3 := 3
TOP_TEST_random_truncated_and_long_blocks_seed3 := random_truncated_and_long_blocks
TOP_RUNS += $(TOP_RUNS_RANDOM)

# Random framing double faults, at two seeds that together run every pair of fault kinds
TOP_RUNS_PAIRS := random_double_framing_faults random_double_framing_faults_seed2
TOP_SEED_random_double_framing_faults := 1
TOP_SEED_random_double_framing_faults_seed2 := 2
TOP_TEST_random_double_framing_faults_seed2 := random_double_framing_faults
TOP_RUNS += $(TOP_RUNS_PAIRS)

# Memory protection: flips through INJECT, upsets written into the buffer models, and a reset with INJECT on
TOP_RUNS_MEMORY := memory_injection_corrected memory_injection_raw memory_double_flip_in_unread_parity_word \
	memory_upsets_back_to_back memory_reset_with_injection memory_flip_smoke
TOP_RUNS += $(TOP_RUNS_MEMORY)

# Two decode engines: engine choice, banks, completions out of order, pass counts to twelve, and long runs at
# twelve passes at two fixed seeds and at eight passes
TOP_RUNS_ENGINES := truncated_block_leaves_engine_for_full_blocks three_blocks_ready_in_one_cycle \
	commit_refuses_pass_counts_out_of_range block_takes_other_engine_completing_at_tlast \
	block_takes_preferred_engine_completing_at_tlast block_ends_in_previous_handoff \
	no_bank_with_three_banks_held bank_taken_in_its_first_free_cycle later_block_completes_first_waits_in_order \
	engine_busy_with_both_engines_busy reset_with_both_engines_decoding corner_cases_on_engine_1 \
	memory_flips_on_both_engines latency_every_pass_count long_b2b12 long_b2b12_seed2 long_b2b8
TOP_SEED_long_b2b12 := 1
TOP_SEED_long_b2b12_seed2 := 2
TOP_TEST_long_b2b12_seed2 := long_b2b12
TOP_SEED_long_b2b8 := 1
TOP_RUNS += $(TOP_RUNS_ENGINES)

# Confidence-weighted erasures: limits, scores, row lists, settings in the records, and the requirements'
# corner cases under WEIGHTED, each block on both engines
TOP_RUNS_WEIGHTED := weighted_row_limit_leaves_parity weighted_column_limit_leaves_parity \
	weighted_column_pass_takes_highest_scores weighted_commit_back_to_back_records weighted_row_list_overflow_with_ties \
	weighted_row_at_capacity_and_one_past weighted_cutoff_and_limit_ends weighted_lost_row_ranks_first \
	weighted_many_failed_rows weighted_corner_cases weighted_mixed_policies_twelve_passes weighted_reset_mid_block \
	weighted_commit_refuses_confidence weighted_small_geometry
TOP_RUNS += $(TOP_RUNS_WEIGHTED)

# Twelve back-to-back blocks at the default build's sustained count of the latency table
TOP_RUNS += sustained

# Second seeds of runs whose behaviour the first seed already checks in the test command. They run in
# make release-runs, once for every release.
RELEASE_RUNS := top_long_b2b4_seed2 top_long_b2b6_seed2 top_long_b2b12_seed2 top_random_single_framing_faults_seed2
TOP_ARGS_sustained := +sustained=12
TOP_CFLAGS := -CFLAGS -I$(CURDIR)/dv/model -CFLAGS -I$(CURDIR)/sw
TOP_SOURCES := -f dv/top/top.f dv/top/top_dpi.c dv/top/tb_invariants.c $(MODEL_C) $(TOP_CFLAGS) --top-module tb

.PHONY: build-top $(addprefix run-top_,$(TOP_RUNS)) $(addprefix test-top_,$(TOP_RUNS))
$(addprefix run-top_,$(TOP_RUNS)): run-top_%:
	@echo "[run] top $*"
	@mkdir -p $(COVERAGE_DATA)
	$(BUILD_DIR)/test/top/sim $(VL_RUN_ARGS) +verilator+coverage+file+$(COVERAGE_DATA)/top_$*.dat \
	  +seed=$(or $(TOP_SEED_$*),$(SEED)) +test=$(or $(TOP_TEST_$*),$*) $(TOP_ARGS_$*)

$(addprefix test-top_,$(TOP_RUNS)): test-top_%: run-top_%

# Top-level build variants, each built once and run on its own tests. Together they take every parameter
# to both of its ends, several parameters a build. The one-engine build is the 64-bit AXI variant, which
# decodes as release 1.1 at the default lanes, and the four-lane build keeps two engines. Each variant runs
# 12 blocks back to back at the count that the latency table of the interface specification gives it as
# sustained (section Latency), and its L at every pass count that it takes.
TOP_VARIANTS := top_p4_streams1 top_p16_axi256 top_axi64 top_small top_small_row_parity8
TOP_PARAMS_top_p4_streams1 := -GCHIEN_LANES=4 -GSTREAMS=1
TOP_PARAMS_top_p16_axi256 := -GCHIEN_LANES=16 -GAXI_DATA_WIDTH=256
TOP_PARAMS_top_axi64 := -GAXI_DATA_WIDTH=64 -GENGINES=1
TOP_PARAMS_top_small := $(PARAMS_small)

# The small geometry with more row than column parity, so that a FAILED row pass can take more failed
# columns than a column pass has parity symbols
TOP_PARAMS_top_small_row_parity8 := -GROWS=24 -GCOLS=20 -GROW_PARITY=8 -GCOL_PARITY=4 -GCHIEN_LANES=4 -GSTREAMS=2 \
	-GENGINES=2

# Sustained pass counts of the latency table
TOP_SUSTAINED_top_p4_streams1 := 6
TOP_SUSTAINED_top_p16_axi256 := 12
TOP_SUSTAINED_top_axi64 := 6
TOP_SUSTAINED_top_small := 4

TOP_TESTS_top_p4_streams1 := smoke throughput_three_passes throughput sustained latency register_access_refused \
	memory_flip_smoke commit_refuses_pass_counts_out_of_range latency_every_pass_count engine_busy_truncated_block \
	engine_busy_at_tlast_boundary
TOP_TESTS_top_p16_axi256 := smoke errors latency sustained short_row_then_failed_last_row throughput memory_flip_smoke \
	latency_every_pass_count
TOP_TESTS_top_axi64 := smoke throughput errors memory_flip_smoke sustained latency latency_every_pass_count \
	commit_refuses_pass_counts_out_of_range engine_busy_truncated_block engine_busy_at_tlast_boundary
TOP_TESTS_top_small := smoke errors latency sustained memory_flip_smoke latency_every_pass_count weighted_small_geometry \
	more_failed_rows_than_column_parity_row_0_clean
# The latency table gives the build with more row than column parity no sustained count, so it runs no
# sustained test
TOP_TESTS_top_small_row_parity8 := smoke errors latency memory_flip_smoke latency_every_pass_count \
	weighted_small_geometry more_failed_rows_than_column_parity_row_0_clean \
	failed_row_pass_erases_six_columns_past_column_parity failed_row_pass_erases_up_to_row_parity_columns

.PHONY: $(addprefix build-,$(TOP_VARIANTS)) $(addprefix run-,$(TOP_VARIANTS)) $(addprefix test-,$(TOP_VARIANTS))
# The default build shares the variants' rule, with no parameters
build-top $(addprefix build-,$(TOP_VARIANTS)): build-%:
	@mkdir -p $(BUILD_DIR)/test
	@rm -f $(BUILD_DIR)/test/$*/sim
	@echo "[build] $*"
	{ $(VL_SIM) $(TOP_SOURCES) $(TOP_PARAMS_$*) -Mdir $(BUILD_DIR)/test/$* -o sim \
	  && $(PYTHON) scripts/cold_classes.py $(BUILD_DIR)/test/$*/Vtb_classes.mk \
	  && $(MAKE) $(VL_MAKE_ARGS) -C $(BUILD_DIR)/test/$* -f Vtb.mk; } > $(BUILD_DIR)/test/$*.build.log 2>&1 \
	  || { tail -40 $(BUILD_DIR)/test/$*.build.log; exit 1; }

$(addprefix run-,$(TOP_VARIANTS)): run-%:
	@$(MAKE) --no-print-directory $(addprefix run-$*_,$(TOP_TESTS_$*))

$(addprefix test-,$(TOP_VARIANTS)): test-%: build-%
	@$(MAKE) --no-print-directory run-$*

# One run of a built variant, so that the test command can run a variant's tests side by side. The
# sustained test is told the build's count from the table.
define TOP_VARIANT_RUN
.PHONY: run-$(1)_$(2) test-$(1)_$(2)
run-$(1)_$(2):
	@echo "[run] $(1) $(2)"
	@mkdir -p $$(COVERAGE_DATA)
	$$(BUILD_DIR)/test/$(1)/sim $$(VL_RUN_ARGS) +verilator+coverage+file+$$(COVERAGE_DATA)/$(1)_$(2).dat \
	  +seed=$$(SEED) +test=$(2)$(if $(filter sustained,$(2)), +sustained=$(TOP_SUSTAINED_$(1)))
test-$(1)_$(2): run-$(1)_$(2)
endef
$(foreach variant,$(TOP_VARIANTS),$(foreach test,$(TOP_TESTS_$(variant)),$(eval $(call TOP_VARIANT_RUN,$(variant),$(test)))))
TOP_VARIANT_RUNS := $(foreach variant,$(TOP_VARIANTS),$(addprefix $(variant)_,$(TOP_TESTS_$(variant))))

# Long runs split into parts that the test command runs side by side. Each part takes its share of the
# cases by +part and +parts and writes a coverage file of its own, and the whole run keeps its target.
# Part run: test, build, run options, part, part count
define RUN_PART
.PHONY: run-$(1)_part$(4) test-$(1)_part$(4)
run-$(1)_part$(4):
	@echo "[run] $(1), part $(4) of $(5)"
	@mkdir -p $$(COVERAGE_DATA)
	$$(BUILD_DIR)/test/$(2)/sim $$(VL_RUN_ARGS) +verilator+coverage+file+$$(COVERAGE_DATA)/$(1)_part$(4).dat \
	  $(3) +part=$(4) +parts=$(5)
test-$(1)_part$(4): run-$(1)_part$(4)
endef

# Split the sweep of start phases four ways
TEST_PARTS_scheduler_sweep := $(addprefix scheduler_sweep_part,1 2 3 4)
$(foreach part,1 2 3 4,$(eval $(call RUN_PART,scheduler_sweep,scheduler_sweep,$(SCHEDULER_SWEEP_ARGS),$(part),4)))

# Split the corner cases by engine round
TEST_PARTS_top_corner_cases_on_engine_1 := $(addprefix top_corner_cases_on_engine_1_part,1 2)
$(foreach part,1 2,$(eval $(call RUN_PART,top_corner_cases_on_engine_1,top,+seed=$(SEED) \
  +test=corner_cases_on_engine_1,$(part),2)))

# Split L at every pass count into two runs of about equal simulated time
TEST_PARTS_top_latency_every_pass_count := $(addprefix top_latency_every_pass_count_part,1 2)
$(foreach part,1 2,$(eval $(call RUN_PART,top_latency_every_pass_count,top,+seed=$(SEED) \
  +test=latency_every_pass_count,$(part),2)))
$(foreach variant,top_p4_streams1 top_p16_axi256, \
  $(eval TEST_PARTS_$(variant)_latency_every_pass_count := $(addprefix $(variant)_latency_every_pass_count_part,1 2)) \
  $(foreach part,1 2,$(eval $(call RUN_PART,$(variant)_latency_every_pass_count,$(variant),+seed=$(SEED) \
    +test=latency_every_pass_count,$(part),2))))

# Unit tests whose parts share one build
SPLIT_UNIT_TESTS := scheduler_sweep

# Model self-test, including the latency table
.PHONY: test-model
test-model:
	@mkdir -p $(BUILD_DIR)/test
	@echo "[build] model self-test"
	$(CC) -std=c11 -O1 -Wall -Wextra -Idv/model -o $(BUILD_DIR)/test/test_dnd_model dv/model/test_dnd_model.c $(MODEL_C)
	$(BUILD_DIR)/test/test_dnd_model

# Framing cases that the rules of the specification still get wrong
.PHONY: test-model_framing_gaps
test-model_framing_gaps:
	@mkdir -p $(BUILD_DIR)/test
	@echo "[build] model framing gaps"
	$(CC) -std=c11 -O1 -Wall -Wextra -Idv/model -o $(BUILD_DIR)/test/test_dnd_model_gaps dv/model/test_dnd_model.c $(MODEL_C)
	$(BUILD_DIR)/test/test_dnd_model_gaps framing-gaps

# Failed rows and columns left by flags-only and weighted settings on the same channel blocks
.PHONY: weighted-comparison
weighted-comparison:
	@mkdir -p $(BUILD_DIR)/test
	@echo "[build] weighted comparison"
	$(CC) -std=c11 -O2 -Wall -Wextra -Idv/model -o $(BUILD_DIR)/test/weighted_comparison dv/model/weighted_comparison.c $(MODEL_C)
	$(BUILD_DIR)/test/weighted_comparison
