# Team EDA tool commands, included by the Makefile

# Simulator: compile and run a testbench in one step, from a random start state
SIM_RUN = poppy sim --threads 1
SIM_START = --seed $(SEED) -initreg random:$(SEED) +seed=$(SEED)

# Top-level tests in the simulator, as test-sim_top_NAME
SIM_TOP_ARGS = -Irtl -Idv/model -Isw -f dv/top/top.f dv/top/top_dpi.c dv/top/tb_invariants.c $(MODEL_C) --top tb
test-sim_top_%:
	@echo "[sim] top $*"
	$(SIM_RUN) $(SIM_TOP_ARGS) $(SIM_START) +test=$*

# Engine testbench in the simulator, as test-sim_engine_pLANES
test-sim_engine_p%:
	@echo "[sim] engine, $* lanes"
	$(SIM_RUN) -Irtl -f dv/engine/engine.f dv/engine/engine_dpi.c $(CODEC_C) --top tb_engine \
	  -G CHIEN_LANES=$* $(SIM_START)

# Elaboration check: no latch, loop, undriven or multiply driven net
MACROS := fakeram_256x128 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
ELAB_RUN = gatesyn lint --rules chip --no-latches --top dnd_top --ours syn/asap7_macros.sv \
	--empty-blackboxes $(addprefix --blackbox ,$(MACROS))

# Synthesis of the full design at the slow corner
SYNTH_TOP ?= dnd_top
SYNTH_RUN = gatesyn tools/synth.tcl $(SYNTH_TOP) $(BUILD_DIR)/synth/$(SYNTH_TOP)

# Equivalence of a netlist with its RTL
EQUIV_RUN = eqcheck --config

# Fail early where a team tool is missing
.PHONY: tools-check
tools-check:
	@for tool in poppy gatesyn; do \
	  command -v $$tool >/dev/null || { echo "missing team tool: $$tool"; exit 1; }; \
	done
