# Team EDA tool commands, included by the Makefile

# Simulator: compile and run a testbench in one step, from a random start state
SIM_RUN = poppy sim --threads 1 --repeat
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

# Output DMA testbench at 128 bits in the simulator, where an unknown value stays unknown. The compile
# check lets a planted fault that does not compile be told from one that the testbench catches.
SIM_DMA_ARGS = -Irtl -f dv/dma/dma.f --top tb_dma -G GEOMETRY=0 -G AXI_DATA_WIDTH=128
.PHONY: build-sim_dma_dvd_128 run-sim_dma_dvd_128 test-sim_dma_dvd_128
build-sim_dma_dvd_128:
	@echo "[sim] output DMA, 128 bits, compile check"
	$(SIM_RUN) --lint-only $(SIM_DMA_ARGS)
run-sim_dma_dvd_128:
	@echo "[sim] output DMA, 128 bits"
	$(SIM_RUN) $(SIM_DMA_ARGS) $(SIM_START)
test-sim_dma_dvd_128: build-sim_dma_dvd_128
	@$(MAKE) --no-print-directory run-sim_dma_dvd_128

# Buffer word code properties in the simulator, as test-sim_secded
test-sim_secded:
	@echo "[sim] buffer word code properties"
	$(SIM_RUN) -Irtl -f dv/secded/secded.f dv/secded/tb_secded_props.sv --top tb_secded_props $(SIM_START)

# Elaboration check: no latch, loop, undriven or multiply driven net
MACROS := fakeram_256x128 fakeram7_256x32 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
ELAB_RUN = gatesyn lint --rules chip --no-latches --top dnd_top --ours syn/asap7_macros.sv \
	--empty-blackboxes $(addprefix --blackbox ,$(MACROS))

# Synthesis at the slow corner, with the build's parameters when the top is the whole design
SYNTH_TOP ?= dnd_top
SYNTH_RUN = gatesyn tools/synth.tcl $(SYNTH_TOP) $(BUILD_OUT)/synth/$(SYNTH_TOP) \
	$(if $(filter dnd_top,$(SYNTH_TOP)),$(PARAMS_$(BUILD)))

# Equivalence of a netlist with its RTL
EQUIV_RUN = eqcheck --config

# Fail early where a team tool is missing
.PHONY: tools-check
tools-check:
	@for tool in poppy gatesyn; do \
	  command -v $$tool >/dev/null || { echo "missing team tool: $$tool"; exit 1; }; \
	done

# Layout: the stock OpenROAD flow scripts with laypnr as their OpenROAD
PNR_THREADS ?= 4
ASAP7_DIR = $(FLOW_HOME)/platforms/asap7
PNR_DIR = $(BUILD_OUT)/pnr
PNR_NETLIST = $(BUILD_OUT)/synth/dnd_top/dnd_top.v
PNR_REPORTS = $(PNR_DIR)/reports/asap7/dnd_top/base
PNR_RESULTS = $(PNR_DIR)/results/asap7/dnd_top/base
PNR_LOGS = $(PNR_DIR)/logs/asap7/dnd_top/base
# The timer's warning for an arc of a corner library that the linked cell lacks, which it leaves untimed
PNR_REPORT_ARGS = --logs $(PNR_LOGS) --skipped-arcs 'STA-1122'
# Keep the flow's copy of the netlist while it matches, or the flow scripts redo every stage
PNR_KEEP = $(foreach file,1_2_yosys.v 1_2_yosys.sdc,$(if $(shell cmp -s $(PNR_RESULTS)/$(file) \
	$(if $(filter %.v,$(file)),$(PNR_NETLIST),syn/constraints.sdc) && echo same),-o $(abspath $(PNR_RESULTS)/$(file))))
PNR_RUN = $(MAKE) --no-print-directory -C $(PNR_DIR) -f $(FLOW_HOME)/Makefile $(PNR_KEEP) \
	DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(abspath $(PNR_DIR)) \
	OPENROAD_EXE=$(shell command -v laypnr) SYNTH_NETLIST_FILES=$(abspath $(PNR_NETLIST)) NUM_CORES=$(PNR_THREADS) \
	MACRO_ROWS=$(PNR_MACRO_ROWS)

# Router DRC of the final layout against the platform's own abstracts, in a run of its own
PNR_RECHECK_REPORT = $(PNR_REPORTS)/drc_recheck.rpt
PNR_RECHECK = RECHECK_TECH_LEF=$(ASAP7_DIR)/lef/asap7_tech_1x_201209.lef \
	RECHECK_LEFS="$(ASAP7_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef $(foreach macro,$(MACROS),$(ASAP7_DIR)/lef/$(macro).lef)" \
	RECHECK_DEF=$(PNR_RESULTS)/6_final.def RECHECK_REPORT=$(PNR_RECHECK_REPORT) \
	laypnr -exit -no_init -threads $(PNR_THREADS) syn/drc_recheck.tcl > $(PNR_DIR)/drc_recheck.log 2>&1

# Equivalence of the routed netlist with the RTL. eqcheck refuses inputs in its own folder and paths
# through links, so the job runs in EQUIV_DIR on copies one folder below it. The synthesis stages name
# the macros without declaring them, and eqcheck skips such hints, so each stage gets the declarations.
EQUIV_DIR = $(BUILD_OUT)/equiv
EQUIV_LIB_GROUPS = AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
	SIMPLE_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib
define EQUIV_INPUTS
	rm -rf $(EQUIV_DIR) && mkdir -p $(EQUIV_DIR)/in
	for group in $(EQUIV_LIB_GROUPS); do \
	  zcat -f $(ASAP7_DIR)/lib/NLDM/asap7sc7p5t_$$group > $(EQUIV_DIR)/in/$${group%%_*}.lib || exit 1; \
	done
	gatesyn ref --top dnd_top $(addprefix --blackbox ,$(MACROS)) --ignore-assertions --threads $(EQUIV_THREADS) \
	  $(PARAMS_$(BUILD)) -o $(EQUIV_DIR)/in/reference.v --findings $(EQUIV_DIR)/reference_findings.txt \
	  -f $(RTL_F) syn/asap7_macros.sv
	cp -r $(BUILD_OUT)/synth/dnd_top/stages $(EQUIV_DIR)/in/stages
	for stage in $(EQUIV_DIR)/in/stages/*.v; do \
	  { zcat -f $$stage; cat $(EQUIV_DIR)/in/reference.v.boxes; } | gzip -1 > $$stage.boxed || exit 1; \
	  mv $$stage.boxed $$stage; \
	done
	cp tools/equiv_routed.yaml $(EQUIV_DIR)/job.yaml
	echo "threads: $(EQUIV_THREADS)" >> $(EQUIV_DIR)/job.yaml
endef
EQUIV_THREADS ?= 4
EQUIV_ROUTED = cd $(EQUIV_DIR) && eqcheck --config job.yaml

# Netlist simulation from unknown state with the PDK's cell models, timing checks off
ASAP7_CELL_MODELS = $(wildcard $(ASAP7_DIR)/verilog/stdcell/*RVT*.v) $(ASAP7_DIR)/verilog/stdcell/empty.v
GATES_SIM = poppy sim --threads 1 --repeat -nospecify $(ASAP7_CELL_MODELS)
