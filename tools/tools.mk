# Tool commands for the steps that run on the team's licensed tools

# Elaboration check: latches, loops, undriven and multiply driven nets
ELAB_TOOL := gatesyn
ELAB_CMD = $(ELAB_TOOL) lint --top $(TOP) --rules chip --check-all --no-latches \
	--clock clk --reset rst_n $(addprefix --ours ,$(MACRO_MODELS)) $(RTL_FILES)

