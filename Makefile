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
BUILDS := default lanes4 lanes16 streams1 engines1 small
PARAMS_default :=
PARAMS_lanes4 := -GCHIEN_LANES=4
PARAMS_lanes16 := -GCHIEN_LANES=16
PARAMS_streams1 := -GSTREAMS=1
PARAMS_engines1 := -GENGINES=1
PARAMS_small := -GROWS=24 -GCOLS=20 -GROW_PARITY=4 -GCOL_PARITY=6 -GCHIEN_LANES=4 -GSTREAMS=2

# Build that synthesis, layout and netlist simulation take, each in a folder of its own
BUILD ?= default
ifeq ($(filter $(BUILD),$(BUILDS)),)
$(error BUILD=$(BUILD) is not one of the shipped builds: $(BUILDS))
endif
BUILD_OUT = $(BUILD_DIR)/$(BUILD)

# Simulation builds run with assertions, coverage counters, random initial state and a fixed seed
VL_SIM := $(VERILATOR) --cc --exe --main --timing --assert --coverage-line --coverage-user --output-groups 0 \
	-Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique -Irtl dv/coverage.vlt

# Compile a verilated testbench in the job slots of make, or with JOBS compiles where make gives none.
# Keep the output ungrouped, because grouping follows the job count and so would give the planted-fault
# copies other files to compile than the product tree. Code run only at start-up is compiled at -O0.
# The recipes name $(MAKE) themselves, because make hands its job slots only to a recipe line whose own
# text holds it. A build whose recipe named it only through a variable compiled one file at a time.
VL_MAKE_ARGS = --no-print-directory $(if $(findstring jobserver,$(MAKEFLAGS)),,-j $(JOBS)) \
	OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1

VL_RUN_ARGS = +verilator+seed+$(SEED) +verilator+rand+reset+2
COVERAGE_DATA = $(BUILD_DIR)/coverage/data

# Cache compiled objects across builds and tree copies where the compiler cache is installed. The
# precompiled headers need the first two sloppiness settings. The cache keeps its check of headers that
# change while a compile reads them, so that a build rewritten under a running compile cannot leave an
# object filed under the new sources.
export OBJCACHE ?= $(if $(shell command -v ccache),ccache)
export CCACHE_DIR ?= $(CURDIR)/build/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_SLOPPINESS ?= pch_defines,time_macros

UNIT_TESTS = codec model model_framing_gaps engine_p4 engine_p8 engine_p16 storage_pool storage_pool_one_engine storage_store storage_store_small \
	storage_store_one_engine storage_parts ranked_list_row ranked_list_failed_rows ranked_list_small secded ingest ingest_one_engine framing_sweep framing_sweep_stray corrector scheduler_p4 scheduler_p8 scheduler_p16 scheduler_sweep scheduler_engine1 \
	scheduler_more_failed_columns_than_column_parity dma_dvd_128 \
	dma_dvd_256 dma_small_64 regs regs_one_engine
SIM_TESTS = sim_engine_p8 sim_dma_dvd_128 sim_secded sim_top_smoke sim_top_errors sim_top_syndrome_bank_handover sim_top_zero_lost_rows \
	sim_top_reset_busy sim_top_sync
TESTS ?= $(TOP_VARIANT_RUNS) $(UNIT_TESTS) $(SIM_TESTS) $(filter-out $(RELEASE_RUNS),$(addprefix top_,$(TOP_RUNS)))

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

# Self-checking tests, one make target each. The top-level build comes first, because most tests share it,
# then the builds of the variants, and a failed build fails every test that needs it. The longest tests
# start next.
comma := ,
space := $(subst ,, )
# Run a split test as its parts
test_runs = $(foreach test,$(1),$(or $(TEST_PARTS_$(test)),$(test)))
test:
	$(PYTHON) scripts/run_tests.py --jobs 4 --first build-top --first-needed-by "$(call test_runs,$(addprefix top_,$(TOP_RUNS)))" \
	  $(foreach variant,$(TOP_VARIANTS),--build build-$(variant)=$(subst $(space),$(comma),$(call test_runs,$(addprefix $(variant)_,$(TOP_TESTS_$(variant)))))) \
	  $(foreach test,$(filter $(SPLIT_UNIT_TESTS),$(TESTS)),--build build-$(test)=$(subst $(space),$(comma),$(TEST_PARTS_$(test)))) \
	  --times dv/test_times.txt --run $(RUN_NAME) --coverage-data $(COVERAGE_DATA) \
	  --record-times $(BUILD_DIR)/test_times.txt $(call test_runs,$(TESTS))

include dv/tests.mk

# Release runs, outside the test command: the second seeds of RELEASE_RUNS, with logs, coverage data and
# times of their own
.PHONY: release-runs
release-runs:
	$(PYTHON) scripts/run_tests.py --jobs 4 --first build-top --first-needed-by "$(RELEASE_RUNS)" \
	  --logs $(BUILD_DIR)/release/logs --times dv/test_times.txt --run $(RUN_NAME) \
	  --coverage-data $(BUILD_DIR)/release/coverage --record-times $(BUILD_DIR)/release/test_times.txt $(RELEASE_RUNS)

# Line and branch coverage of the regression's own runs, with the test plan's cover points. Every
# Verilator test must have left its data, so a regression that has not run is run first. Under make -j
# the report waits for a test target on the same command line, because a second regression started
# beside it would rebuild the testbenches that the first one is running.
# A known failing run stops before it writes its data, so it is not expected to leave any.
KNOWN_FAILING := $(shell awk '!/^\#/ {print $$1}' dv/known_failures.txt)
COVERAGE_TESTS = $(filter-out codec model model_framing_gaps framing_sweep framing_sweep_stray sim_% $(KNOWN_FAILING),$(call test_runs,$(TESTS)))
.PHONY: coverage
coverage: | $(filter test,$(MAKECMDGOALS))
	@test -f $(COVERAGE_DATA)/complete || $(MAKE) --no-print-directory test
	$(PYTHON) scripts/coverage.py --data $(COVERAGE_DATA) --out $(BUILD_DIR)/coverage --expect "$(COVERAGE_TESTS)" \
	  --variants "$(TOP_VARIANTS)" $(COVERAGE_ARGS)

# Planted faults, one copy of the committed tree each. A fault takes the runs of its test target in order,
# follow-on runs and runs that an assertion must stop included, until one of them catches it, and each
# run ends at its first failing check. Waived survivors and their reasons:
# M05 widens a loop over the locator terms by one, and the extra write falls outside the array,
# which the language discards. M26 sets the data field of a read request, which the buffer pool never
# reads for the drain port.
MUTANT_WAIVE := M05,M26

# Survivors proved equivalent to the design by a miter each in formal/, rerun with every mutant run
MUTANT_PROVED := M07,M12,M34,M36,M38,M46,M50,M51,M53,M56,M57
# With the regression on the same command line, each fault waits for the product build of its test, and
# then compiles only the files that its change reaches. The run name keeps it from taking the marks of
# an earlier regression for those of this one.
RUN_NAME := $(shell date +%s%N)
MUTANT_AFTER = $(if $(filter test,$(MAKECMDGOALS)),--after build/logs/done --run $(RUN_NAME))
.PHONY: mutant-runs
mutants: mutant-proofs checker-faults mutant-runs

mutant-runs:
	$(PYTHON) scripts/mutants.py run --jobs 4 --times dv/test_times.txt $(MUTANT_AFTER) --waive $(MUTANT_WAIVE) \
	  --proved $(MUTANT_PROVED)

.PHONY: mutant-proofs
mutant-proofs:
	$(PYTHON) scripts/mutant_proofs.py --build $(abspath $(BUILD_DIR))/formal $(MUTANT_PROVED)

# Deliberate test bugs that the syndrome invariant checker of the top-level testbench must catch.
# A fault counts only if the checker's own message is in its log.
.PHONY: checker-faults
checker-faults:
	$(PYTHON) scripts/mutants.py run --table dv/checker_faults.tsv --jobs 1 $(MUTANT_AFTER)
	@for fault in $$(awk -F'\t' '!/^#/ && $$1 != "id" {print $$1}' dv/checker_faults.tsv); do \
	  if grep -q '^ERROR \[invariants\]' build/mutants/$$fault.log; then \
	    echo "[checker-faults] $$fault caught by the invariant checker"; \
	  else \
	    echo "[checker-faults] $$fault not caught by the invariant checker"; exit 1; \
	  fi; \
	done

# Proofs at the small geometry, and one of the scheduler with more row than column parity, run side by
# side in the job slots of make, or FORMAL_JOBS at once without them. Each must end in PASS.
PROOFS := pool queue dma scheduler scheduler_engine1 scheduler_row_parity engine corrector bound bound_engine1 bound_bmc bound_bmc_engine1 \
	pass_time pass_time_engine1 pass_time_deadline pass_time_deadline_engine1 wait_budget wait_budget_engine1 \
	wait_engine wait_engine_engine1 secded secded_read secded_linear secded_double ranked_list
FORMAL_JOBS ?= $(words $(PROOFS) $(OPEN_PROOFS))
# Proofs that do not close yet. They run with the others and are listed in dv/known_failures.txt, so
# they are reported but do not fail the target.
OPEN_PROOFS := pass_time_wait pass_time_wait_engine1
# The direct wait budget proofs run to their five-minute limit, so they start first and do not hold
# the last slot at the end of the run. The longest of the passing proofs follow them, longest first.
FORMAL_FIRST := $(OPEN_PROOFS) wait_engine secded_read queue bound_bmc bound_bmc_engine1 pass_time pass_time_engine1
FORMAL_ORDER := $(FORMAL_FIRST) $(filter-out $(FORMAL_FIRST),$(PROOFS) $(OPEN_PROOFS))
.PHONY: formal $(addprefix proof-,$(PROOFS) $(OPEN_PROOFS))
formal:
	@rm -rf $(BUILD_DIR)/formal/results; mkdir -p $(BUILD_DIR)/formal/results
	-@$(MAKE) --no-print-directory -k $(if $(findstring jobserver,$(MAKEFLAGS)),,-j $(FORMAL_JOBS)) \
	  $(addprefix proof-,$(FORMAL_ORDER))
	@for proof in $(OPEN_PROOFS); do \
	  if test -f $(BUILD_DIR)/formal/results/$$proof.pass; then \
	    echo "[formal] $$proof passes in this run (dv/known_failures.txt says when it does not)"; \
	  else \
	    echo "[formal] $$proof is a known failure (dv/known_failures.txt)"; \
	  fi; \
	done
	@passed=$$(for proof in $(PROOFS); do test -f $(BUILD_DIR)/formal/results/$$proof.pass && echo $$proof; done | wc -l); \
	failed=$$(( $(words $(PROOFS)) - passed )); \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

$(addprefix proof-,$(PROOFS) $(OPEN_PROOFS)): proof-%:
	@echo "[formal] $* started"
	@mkdir -p $(BUILD_DIR)/formal/results
	@if (cd formal && sby -f $*.sby -d $(abspath $(BUILD_DIR))/formal/$* > /dev/null); then \
	  touch $(BUILD_DIR)/formal/results/$*.pass; \
	fi; \
	echo "[formal] $*: $$(tail -n 1 $(BUILD_DIR)/formal/$*/logfile.txt 2>/dev/null || echo 'no log')"; \
	test -f $(BUILD_DIR)/formal/results/$*.pass

# The double flips take the encoder's linearity as an assumption, so its proof runs first
proof-secded_double: proof-secded_linear

# The wait budget proofs without the five-minute limit, for a release and never in the test command.
# RELEASE_TIMEOUT (seconds) sets a limit of its own, so that a run can end undecided at a known time.
RELEASE_PROOFS := wait_engine pass_time_wait pass_time_wait_engine1
# The engine lemma with 16 Chien lanes, run on its own
RELEASE_VARIANTS := wait_engine_lanes16
RELEASE_TIMEOUT ?=
.PHONY: formal-release $(addprefix proof-release-,$(RELEASE_PROOFS) $(RELEASE_VARIANTS))
formal-release:
	@$(MAKE) --no-print-directory -k $(if $(findstring jobserver,$(MAKEFLAGS)),,-j 2) \
	  $(addprefix proof-release-,$(RELEASE_PROOFS))

# Feed the proof's own .sby with its limit replaced, because sby takes no limit on the command line
$(addprefix proof-release-,$(RELEASE_PROOFS) $(RELEASE_VARIANTS)): proof-release-%:
	@echo "[formal-release] $* started"
	@mkdir -p $(BUILD_DIR)/formal/release
	@dir=$(abspath $(BUILD_DIR))/formal/release/$*; start=$$(date +%s); \
	sed -e '/^timeout/d' $(if $(RELEASE_TIMEOUT),-e '/^\[options\]/a timeout $(RELEASE_TIMEOUT)') formal/$*.sby | \
	  (cd formal && sby -f -d $$dir > /dev/null); \
	seconds=$$(( $$(date +%s) - start )); \
	case "$$(tail -n 1 $$dir/logfile.txt 2>/dev/null)" in \
	  *"DONE (PASS"*) result=PASS ;; \
	  *"DONE (FAIL"*) result=FAIL ;; \
	  *"DONE (UNKNOWN"*|*"DONE (TIMEOUT"*) result="still undecided" ;; \
	  *) result="no result (see $$dir/logfile.txt)" ;; \
	esac; \
	echo "[formal-release] $*: $$result after $$seconds s"; \
	test "$$result" = PASS

synth:
	$(SYNTH_RUN)

# Layout to GDS at both corners, equivalence of the routed netlist, and the sign-off summary
.PHONY: pnr pnr-layout pnr-equiv pnr-summary
# The summary runs even when a step fails, and fails itself on the reports that step did not write
pnr:
	-@$(MAKE) --no-print-directory pnr-layout
	-@$(MAKE) --no-print-directory pnr-recheck
	-@$(MAKE) --no-print-directory pnr-equiv
	@$(MAKE) --no-print-directory pnr-summary

# Macro rows of syn/macro_rows.tcl in place of the macro placer, where 1
PNR_MACRO_ROWS ?= 1

# Fast SIMPLE library with the arcs of the slow one, which syn/config.mk reads at the BC corner
PNR_FAST_LIB = $(PNR_DIR)/fast_lib/asap7sc7p5t_SIMPLE_RVT_FF_nldm.lib
$(PNR_FAST_LIB): syn/fast_library.py
	$(PYTHON) syn/fast_library.py --slow $(ASAP7_DIR)/lib/NLDM/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
	  --fast $(ASAP7_DIR)/lib/NLDM/asap7sc7p5t_SIMPLE_RVT_FF_nldm_211120.lib.gz --out $@

# Keep the flow's exit status for the summary. The fast library is made in the recipe, after the old
# status is removed, so that a failure there cannot leave the status of an earlier layout behind.
pnr-layout:
	@rm -f $(PNR_DIR)/exit_status
	@$(MAKE) --no-print-directory -s $(PNR_FAST_LIB)
	@test -f $(PNR_NETLIST) || $(MAKE) --no-print-directory synth
	@mkdir -p $(PNR_DIR)
	@echo "[pnr] layout of $(PNR_NETLIST)"
	$(PNR_RUN); status=$$?; echo $$status > $(PNR_DIR)/exit_status; exit $$status

# Check the routed wires again against the platform's macro abstracts, because the layout reads them
# with the pin edge keep-out of syn/macro_pin_keepout.tcl
.PHONY: pnr-recheck
pnr-recheck:
	@rm -f $(PNR_RECHECK_REPORT)
	@echo "[pnr] router DRC of the final layout against the platform's abstracts"
	$(PNR_RECHECK) || { rm -f $(PNR_RECHECK_REPORT); exit 1; }

EQUIV_NETLIST ?= $(PNR_RESULTS)/6_final.v
pnr-equiv:
	@echo "[pnr] equivalence of the routed netlist with the RTL"
	$(EQUIV_INPUTS)
	cp $(EQUIV_NETLIST) $(EQUIV_DIR)/in/routed.v
	($(EQUIV_ROUTED)) > $(EQUIV_DIR)/run.log 2>&1; echo $$? > $(EQUIV_DIR)/exit_status
	@tail -n 3 $(EQUIV_DIR)/run.log

# Sign-off at the stated clock, in ps
pnr-summary:
	$(PYTHON) scripts/pnr_report.py --layout $(PNR_DIR)/exit_status --reports $(PNR_REPORTS) \
	  --results $(PNR_RESULTS) --recheck-drc $(PNR_RECHECK_REPORT) --clocks core_clock=2778 --equivalence $(EQUIV_DIR)/exit_status \
	  --proved-netlist $(EQUIV_DIR)/in/routed.v $(PNR_REPORT_ARGS)

# Synthesized netlist in the simulator: leaving reset from unknown state, and one top-level test
GATES_NETLIST ?= $(PNR_NETLIST)
GATES_TEST ?= errors
GATES_BLOCKS ?= 2
.PHONY: gates gates-reset gates-top
gates: gates-reset gates-top

gates-reset:
	@test -f $(GATES_NETLIST) || $(MAKE) --no-print-directory synth
	@echo "[gates] reset of $(GATES_NETLIST)"
	$(GATES_SIM) -f dv/gates/reset_gates.f $(GATES_NETLIST) --top tb_gate_reset --seed $(SEED)

gates-top:
	@test -f $(GATES_NETLIST) || $(MAKE) --no-print-directory synth
	@echo "[gates] test $(GATES_TEST) with $(GATES_BLOCKS) blocks on $(GATES_NETLIST)"
	@start=$$(date +%s); \
	$(GATES_SIM) +define+DND_GATE_LEVEL -Irtl -Idv/model -Isw -f dv/gates/top_gates.f $(GATES_NETLIST) \
	  dv/top/top_dpi.c $(MODEL_C) --top tb $(PARAMS_$(BUILD)) --seed $(SEED) +seed=$(SEED) +test=$(GATES_TEST) \
	  +blocks=$(GATES_BLOCKS); \
	status=$$?; \
	echo "[gates] test $(GATES_TEST) took $$(($$(date +%s) - start)) s of wall-clock time"; \
	exit $$status

clean:
	rm -rf $(BUILD_DIR)
