# Dandenong-ECC build, lint and test

include tools/flow.mk

BUILD_DIR ?= build
SEED ?= 1
JOBS ?= $(shell nproc)
PYTHON ?= python3
CC ?= cc

VERILATOR ?= verilator
SLANG ?= slang
RTL_F := rtl/dnd_top.f
LINT_WAIVERS := rtl/dnd_lint.vlt

# Shipped builds: the default and the ends of every parameter
BUILDS := default lanes4 lanes16 streams1 small
PARAMS_default :=
PARAMS_lanes4 := -GCHIEN_LANES=4
PARAMS_lanes16 := -GCHIEN_LANES=16
PARAMS_streams1 := -GSTREAMS=1
PARAMS_small := -GROWS=24 -GCOLS=20 -GROW_PARITY=4 -GCOL_PARITY=6 -GCHIEN_LANES=4 -GSTREAMS=2

# Simulation builds run with assertions, random initial state and a fixed seed
VL_SIM := $(VERILATOR) --binary --timing --assert -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
	--x-assign unique --x-initial unique -Irtl -CFLAGS -O1
VL_RUN_ARGS = +verilator+seed+$(SEED) +verilator+rand+reset+2

UNIT_TESTS = codec model engine_p4 engine_p8 engine_p16 storage ingest corrector scheduler_p4 scheduler_p8 \
	scheduler_p16 scheduler_sweep dma_dvd_128 dma_dvd_256 dma_small_64 regs
TOP_TESTS = $(addprefix top_,$(TOP_RUNS)) $(TOP_VARIANTS)
SIM_TESTS = sim_engine_p8 sim_top_smoke sim_top_errors sim_top_r2 sim_top_s3 sim_top_reset_busy sim_top_sync
TESTS ?= $(UNIT_TESTS) $(TOP_TESTS) $(SIM_TESTS)

.PHONY: all lint elab test $(addprefix lint-,$(BUILDS)) mutants synth clean

all: lint elab test

# Lint every shipped build with both front ends
lint: $(addprefix lint-,$(BUILDS))

$(addprefix lint-,$(BUILDS)): lint-%:
	@echo "[lint] $* build"
	$(VERILATOR) --lint-only -Wall -Irtl $(LINT_WAIVERS) -f $(RTL_F) --top-module dnd_top $(PARAMS_$*)
	$(SLANG) -q -Irtl -f $(RTL_F) --top dnd_top $(PARAMS_$*)

# Elaborate the whole design in the synthesis front end
elab:
	@echo "[elab] default build"
	$(ELAB_RUN) -f $(RTL_F)

# Self-checking tests, one make target each
test:
	@$(MAKE) --no-print-directory build-top || true
	$(PYTHON) scripts/run_tests.py --jobs 4 $(TESTS)

include dv/tests.mk

# Line and branch coverage in Verilator over the regression's runs, with the test plan's cover points
.PHONY: coverage
coverage:
	$(PYTHON) scripts/coverage.py --jobs 4 --seed $(SEED) \
	  --build-options "$(VL_SIM) --coverage-line --coverage-user" --run-options "$(VL_RUN_ARGS)" \
	  --unit "$(UNIT_TESTS)" --top "$(TOP_RUNS)" --variants "$(TOP_VARIANTS)" $(COVERAGE_ARGS)

# Planted faults, one copy of the committed tree each. Waived survivors and their reasons:
# M05 widens a loop over the locator terms by one, and the extra write falls outside the array,
# which the language discards. M26 sets the data field of a read request, which the buffer pool never
# reads for the drain port.
MUTANT_WAIVE := M05,M26

# Survivors proved equivalent to the design by a miter each in formal/, rerun before every mutant run
MUTANT_PROVED := M07,M11,M12
mutants: mutant-proofs
	$(PYTHON) scripts/mutants.py run --jobs 4 --waive $(MUTANT_WAIVE) --proved $(MUTANT_PROVED)

.PHONY: mutant-proofs
mutant-proofs:
	$(PYTHON) scripts/mutant_proofs.py --build $(abspath $(BUILD_DIR))/formal $(MUTANT_PROVED)

# Proofs at the small geometry, each must end in PASS
.PHONY: formal
formal:
	@passed=0; failed=0; \
	for proof in pool queue dma scheduler engine corrector bound; do \
	  echo "[formal] $$proof"; \
	  if (cd formal && sby -f $$proof.sby -d $(abspath $(BUILD_DIR))/formal/$$proof > /dev/null); then \
	    passed=$$((passed + 1)); \
	  else \
	    failed=$$((failed + 1)); \
	  fi; \
	  tail -n 1 $(BUILD_DIR)/formal/$$proof/logfile.txt; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

synth:
	$(SYNTH_RUN)

clean:
	rm -rf $(BUILD_DIR)
