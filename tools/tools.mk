# Tool commands for the steps that run on the team's licensed tools

# Elaboration check: latches, loops, undriven and multiply driven nets, called
# with the top and its file list
ELAB_TOOL := gatesyn
ELAB_CMD = $(ELAB_TOOL) lint --top $(1) --rules chip --check-all --no-latches \
	--clock clk --reset rst_n $(addprefix --ours ,$(MACRO_MODELS)) -f $(2)

# Synthesis at the slow corner, with the platform of OpenROAD-flow-scripts
SYNTH_TOOL := gatesyn
SYNTH_PLATFORM ?= $(FLOW_HOME)/platforms/asap7
SYNTH_EFFORT ?= medium
# A top other than lv_top is read from its own file list, rtl/TOP.f
SYNTH_RTL_F = $(if $(filter lv_top,$(TOP)),$(RTL_F),rtl/$(TOP).f)
SYNTH_CMD = SYNTH_TOP=$(TOP) $(SYNTH_TOOL) tools/synth.tcl $(SYNTH_PLATFORM) $(SYNTH_RTL_F) \
	$(SYNTH_SDC) $(SYNTH_DIR) $(JOBS) $(SYNTH_EFFORT)

# Layout synthesis, with each unit kept as a module of its own
PNR_SYNTH_CMD = SYNTH_TOP=$(TOP) $(SYNTH_TOOL) tools/pnr_synth.tcl $(SYNTH_PLATFORM) $(SYNTH_RTL_F) $(SYNTH_SDC) \
	$(PNR_DIR)/synth $(JOBS) "$(addprefix lv_,$(PNR_ALL_UNITS))"

# Place and route under OpenROAD-flow-scripts
PNR_TOOL := laypnr
PNR_FLOW_VARS = OPENROAD_EXE=$(or $(shell command -v $(PNR_TOOL)),$(error $(PNR_TOOL) is not on PATH))

# Equivalence of each routed unit inside the top level, with the other units
# compared at their ports
EQ_CMD = tools/prove_routed.sh $(SYNTH_PLATFORM) $(PNR_DIR) $(SYNTH_RTL_F) $(TOP) "$(PNR_ALL_UNITS)" \
	"$(PNR_UNBOXED)"

# Gate netlist runs in the four-state simulator, with the defines of the top
# that the netlist target names
SIM4_TOOL := poppy
NETLIST_SIM = $(SIM4_TOOL) sim -nospecify --seed 1 --build-threads $(JOBS) \
	$(addprefix +define+,$(NETLIST_DEFINES_$*))
NETLIST_RESET_CMD = $(NETLIST_SIM) --top lv_reset_tb $(NETLIST_SOURCES) syn/netlist/lv_reset_tb.sv
NETLIST_TEST_CMD = $(NETLIST_SIM) --top lv_tb $(NETLIST_SOURCES) $(NETLIST_TB_FILES) \
	+case=$(NETLIST_DIR)/cases/$(NETLIST_CASE_$*)

# CORDIC unit bench in the four-state simulator
CORDIC_SIM4_CMD = $(SIM4_TOOL) sim --top lv_cordic_tb --seed 1 --build-threads $(JOBS) \
	$(CORDIC_SOURCES) +vectors=$(CORDIC_SIM4_DIR)/vectors.txt

# Levee-USBL properties on the small testbench in the four-state simulator,
# called with the seed
PROP_SIM_CMD = $(SIM4_TOOL) sim -f formal/lv_usbl_prop_tb.f --top lv_usbl_prop_tb --seed $(1) \
	--build-threads $(JOBS) +seed=$(1) +cycles=$(PROP_SIM_CYCLES)
