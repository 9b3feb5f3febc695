# Tool commands for the steps that run on the team's licensed tools

# Elaboration check: latches, loops, undriven and multiply driven nets
ELAB_TOOL := gatesyn
ELAB_CMD = $(ELAB_TOOL) lint --top $(TOP) --rules chip --check-all --no-latches \
	--clock clk --reset rst_n $(addprefix --ours ,$(MACRO_MODELS)) $(RTL_FILES)

# Synthesis at the slow corner, with the platform of OpenROAD-flow-scripts
SYNTH_TOOL := gatesyn
SYNTH_PLATFORM ?= $(FLOW_HOME)/platforms/asap7
SYNTH_EFFORT ?= medium
SYNTH_CMD = $(SYNTH_TOOL) tools/synth.tcl $(SYNTH_PLATFORM) $(RTL_F) $(SYNTH_SDC) $(SYNTH_DIR) \
	$(JOBS) $(SYNTH_EFFORT)
