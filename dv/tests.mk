# Test targets: build-NAME compiles, run-NAME runs, test-NAME does both

# Verilator testbench: name, top module, file list, C sources, compile options, run options
define VL_TEST
.PHONY: build-$(1) run-$(1) test-$(1)
build-$(1):
	@mkdir -p $$(BUILD_DIR)/test
	@echo "[build] $(1)"
	$$(VL_SIM) -f $(3) $(4) $(5) --top-module $(2) -Mdir $$(BUILD_DIR)/test/$(1) -o sim > $$(BUILD_DIR)/test/$(1).build.log 2>&1 \
	  || { tail -40 $$(BUILD_DIR)/test/$(1).build.log; exit 1; }
run-$(1):
	@echo "[run] $(1)"
	$$(BUILD_DIR)/test/$(1)/sim $$(VL_RUN_ARGS) $(6)
test-$(1): build-$(1)
	@$$(MAKE) --no-print-directory run-$(1)
endef

CODEC_C := dv/model/dnd_codec.c

$(eval $(call VL_TEST,ingest,tb_ingest,dv/ingest/ingest.f,dv/ingest/ingest_ref.c $(CODEC_C),,+seed=$(SEED)))
$(eval $(call VL_TEST,regs,tb_regs,dv/regs/regs.f,dv/regs/regs_dpi.c,-CFLAGS -I$(CURDIR)/sw,+seed=$(SEED)))
$(eval $(call VL_TEST,dma_dvd_128,tb_dma,dv/dma/dma.f,,-GGEOMETRY=0 -GAXI_DATA_WIDTH=128,+seed=$(SEED)))
$(eval $(call VL_TEST,dma_dvd_256,tb_dma,dv/dma/dma.f,,-GGEOMETRY=0 -GAXI_DATA_WIDTH=256,+seed=$(SEED)))
$(eval $(call VL_TEST,dma_small_64,tb_dma,dv/dma/dma.f,,-GGEOMETRY=1 -GAXI_DATA_WIDTH=64,+seed=$(SEED)))

# Reference codec against the reedsolo package
.PHONY: test-codec
test-codec:
	$(PYTHON) dv/scripts/check_codec.py
$(foreach lanes,4 8 16,$(eval $(call VL_TEST,engine_p$(lanes),tb_engine,dv/engine/engine.f,dv/engine/engine_dpi.c $(CODEC_C),-GCHIEN_LANES=$(lanes),+seed=$(SEED))))

# Storage: pool, store and memory parts, plus illegal ownership runs caught by assertions
.PHONY: build-storage run-storage test-storage
build-storage:
	$(PYTHON) dv/storage/run_storage.py --out $(BUILD_DIR)/test/storage --stage build
run-storage:
	$(PYTHON) dv/storage/run_storage.py --out $(BUILD_DIR)/test/storage --stage run
test-storage:
	$(PYTHON) dv/storage/run_storage.py --out $(BUILD_DIR)/test/storage

MODEL_C := dv/model/dnd_model.c $(CODEC_C)
$(eval $(call VL_TEST,corrector,tb_corrector,dv/scheduler/corrector.f,,,))
$(foreach lanes,4 8 16,$(eval $(call VL_TEST,scheduler_p$(lanes),tb_scheduler,dv/scheduler/scheduler.f,dv/scheduler/scheduler_ref.c $(MODEL_C),-GCHIEN_LANES=$(lanes),)))
$(eval $(call VL_TEST,scheduler_sweep,tb_scheduler,dv/scheduler/scheduler.f,dv/scheduler/scheduler_ref.c $(MODEL_C),,+sweep=1 +sweep_passes=4))

# Top level: one build, one run per test
TOP_RUNS := smoke errors throughput latency r1 r1_enable r2 r3 r4 r5 r6 r7 r8 s4 l1 l2 l3 l5 write_error ring_full \
	no_buffer queue_full irq s1 s2 s3 s5 commit_refused raw_boundary reset reset_busy first_cycle sync

# Review cases
TOP_RUNS_REVIEW := b1_false_marks b1_early_marks b1_short_rows b2_slow_clear b2_clear_between b2_idle_stream \
	b2_no_slots b2_same_ring b3_short_row_tail b4_tlast_mark
TOP_RUNS += $(TOP_RUNS_REVIEW)

# Corner cases of the requirements
TOP_RUNS_CORNER :=
TOP_RUNS += $(TOP_RUNS_CORNER)

# Long runs
TOP_RUNS_LONG :=
TOP_RUNS += $(TOP_RUNS_LONG)
TOP_CFLAGS := -CFLAGS -I$(CURDIR)/dv/model -CFLAGS -I$(CURDIR)/sw
TOP_SOURCES := -f dv/top/top.f dv/top/top_dpi.c $(MODEL_C) $(TOP_CFLAGS) --top-module tb

.PHONY: build-top $(addprefix run-top_,$(TOP_RUNS)) $(addprefix test-top_,$(TOP_RUNS))
build-top:
	@mkdir -p $(BUILD_DIR)/test
	@echo "[build] top"
	$(VL_SIM) $(TOP_SOURCES) -Mdir $(BUILD_DIR)/test/top \
	  -o sim > $(BUILD_DIR)/test/top.build.log 2>&1 || { tail -40 $(BUILD_DIR)/test/top.build.log; exit 1; }

$(addprefix run-top_,$(TOP_RUNS)): run-top_%:
	@echo "[run] top $*"
	$(BUILD_DIR)/test/top/sim $(VL_RUN_ARGS) +seed=$(SEED) +test=$*

$(addprefix test-top_,$(TOP_RUNS)): test-top_%: run-top_%

# Top-level build variants, each built once and run on its own tests
TOP_VARIANTS := top_p4 top_axi64 top_axi256 top_streams1
TOP_PARAMS_top_p4 := -GCHIEN_LANES=4
TOP_PARAMS_top_axi64 := -GAXI_DATA_WIDTH=64
TOP_PARAMS_top_axi256 := -GAXI_DATA_WIDTH=256
TOP_PARAMS_top_streams1 := -GSTREAMS=1
TOP_TESTS_top_p4 := smoke r4
TOP_TESTS_top_axi64 := smoke throughput
TOP_TESTS_top_axi256 := smoke throughput
TOP_TESTS_top_streams1 := smoke latency

.PHONY: $(addprefix build-,$(TOP_VARIANTS)) $(addprefix run-,$(TOP_VARIANTS)) $(addprefix test-,$(TOP_VARIANTS))
$(addprefix build-,$(TOP_VARIANTS)): build-%:
	@mkdir -p $(BUILD_DIR)/test
	@echo "[build] $*"
	$(VL_SIM) $(TOP_SOURCES) $(TOP_PARAMS_$*) -Mdir $(BUILD_DIR)/test/$* \
	  -o sim > $(BUILD_DIR)/test/$*.build.log 2>&1 || { tail -40 $(BUILD_DIR)/test/$*.build.log; exit 1; }

$(addprefix run-,$(TOP_VARIANTS)): run-%:
	@set -e; for test in $(TOP_TESTS_$*); do \
	  echo "[run] $* $$test"; \
	  $(BUILD_DIR)/test/$*/sim $(VL_RUN_ARGS) +seed=$(SEED) +test=$$test; \
	done

$(addprefix test-,$(TOP_VARIANTS)): test-%: build-%
	@$(MAKE) --no-print-directory run-$*

# Model self-test, including the latency table
.PHONY: test-model
test-model:
	@mkdir -p $(BUILD_DIR)/test
	@echo "[build] model self-test"
	$(CC) -std=c11 -O1 -Wall -Wextra -Idv/model -o $(BUILD_DIR)/test/test_dnd_model dv/model/test_dnd_model.c $(MODEL_C)
	$(BUILD_DIR)/test/test_dnd_model
