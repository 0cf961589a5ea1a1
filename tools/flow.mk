# Team EDA tool commands, included by the Makefile

# Simulator: compile and run a testbench in one step
SIM_RUN = poppy sim --check on
SIM_SEED = --seed
SIM_TOP = --top
SIM_FILELIST = -f
SIM_DEFINE = -D
SIM_PARAM = -G
SIM_RANDOM_STATE = -initreg random:$(1)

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
