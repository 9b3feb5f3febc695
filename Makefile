# Levee-TDOA build and test

TOP := lv_top
BUILD := build
RTL_F := rtl/lv_top.f
MACRO_F := rtl/sim/macros.f
RTL_FILES = -f $(RTL_F)
MACRO_MODELS = $(filter-out +%,$(shell cat $(MACRO_F)))
PROOF_PARAMS := -GN_CH=2 -GN_CODES=2 -GMAX_TAPS=8
JOBS ?= $(shell nproc)
PYTHON ?= python3

VERILATOR ?= verilator
COVERAGE_FLAGS ?=
# Compile the code that runs once without optimization, and the rest at -O2
# with link-time optimization, which inlines the run-time library's
# assertion-control query that every assertion and cover point makes each cycle
VERILATOR_CPP_OPT ?= -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O2" -CFLAGS -flto=$(JOBS) -LDFLAGS -flto=$(JOBS)
export VERILATOR_CPP_OPT
VERILATOR_BUILD = $(VERILATOR) --binary --timing --assert -O2 -j $(JOBS) $(COVERAGE_FLAGS) \
	--x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
	$(VERILATOR_CPP_OPT) -CFLAGS -Wno-unknown-warning-option

# Keep the model's case folders by content, so that repeated runs and the
# mutant runs in their own copies skip the model step
export LV_MODEL_CACHE ?= $(abspath $(BUILD))/model_cache

# The checker folder also holds the companion's checkers, so the Levee-TDOA
# testbench takes its own from a list
CHECKERS := $(shell cat dv/checkers/tdoa.f)
TB_FILES := dv/tb/lv_tb_digitizer.sv dv/tb/lv_tb_apb.sv dv/tb/lv_tb_sink.sv dv/tb/lv_tb_monitor.sv \
	dv/tb/lv_tb_trace.sv dv/tb/lv_tb_queue.sv dv/tb/lv_tb.sv

include tools/tools.mk

# Synthesis and timing at the slow corner, each top in a folder of its own
SYNTH_DIR = $(BUILD)/synth/$(TOP)
SYNTH_SDC := syn/lv_top.sdc

.PHONY: all lint elab test test-long coverage synth synth-top tb usbl-tb clean

all: lint elab test

# Lint both tops at both parameter sets
# Verilator reads rtl/lv_usbl_top.vlt for lv_usbl_top, which waives UNUSEDPARAM
# for the Levee-TDOA solver and record constants of lv_pkg by name, because
# the Levee-USBL build does not use them.
USBL_TOP := lv_usbl_top
USBL_F := rtl/lv_usbl_top.f
USBL_WAIVERS := rtl/lv_usbl_top.vlt

# Run the eight lint runs side by side
LINT_RUNS := verilator-tdoa-full verilator-tdoa-proof slang-tdoa-full slang-tdoa-proof \
	verilator-usbl-full verilator-usbl-proof slang-usbl-full slang-usbl-proof
.PHONY: $(addprefix lint-,$(LINT_RUNS))

lint:
	@$(MAKE) --no-print-directory -j $(JOBS) --output-sync=target $(addprefix lint-,$(LINT_RUNS))
	@echo "lint: passed"

lint-verilator-tdoa-full:
	@echo "lint: verilator -Wall, lv_top full size"
	$(VERILATOR) --lint-only -Wall --top-module lv_top -f $(RTL_F) -f $(MACRO_F)

lint-verilator-tdoa-proof:
	@echo "lint: verilator -Wall, lv_top proof size"
	$(VERILATOR) --lint-only -Wall --top-module lv_top $(PROOF_PARAMS) -f $(RTL_F) -f $(MACRO_F)

lint-slang-tdoa-full:
	@echo "lint: slang, lv_top full size"
	slang --top lv_top -f $(RTL_F) -f $(MACRO_F) -q

lint-slang-tdoa-proof:
	@echo "lint: slang, lv_top proof size"
	slang --top lv_top -G N_CH=2 -G N_CODES=2 -G MAX_TAPS=8 -f $(RTL_F) -f $(MACRO_F) -q

lint-verilator-usbl-full:
	@echo "lint: verilator -Wall, $(USBL_TOP) full size"
	$(VERILATOR) --lint-only -Wall --top-module $(USBL_TOP) $(USBL_WAIVERS) -f $(USBL_F) -f $(MACRO_F)

lint-verilator-usbl-proof:
	@echo "lint: verilator -Wall, $(USBL_TOP) proof size"
	$(VERILATOR) --lint-only -Wall --top-module $(USBL_TOP) $(PROOF_PARAMS) $(USBL_WAIVERS) -f $(USBL_F) \
		-f $(MACRO_F)

lint-slang-usbl-full:
	@echo "lint: slang, $(USBL_TOP) full size"
	slang --top $(USBL_TOP) -f $(USBL_F) -f $(MACRO_F) -q

lint-slang-usbl-proof:
	@echo "lint: slang, $(USBL_TOP) proof size"
	slang --top $(USBL_TOP) -G N_CH=2 -G N_CODES=2 -G MAX_TAPS=8 -f $(USBL_F) -f $(MACRO_F) -q

# Elaborate both tops for synthesis
elab:
	@echo "elab: reading lv_top for latches, loops and drivers"
	$(call ELAB_CMD,lv_top,$(RTL_F))
	@echo "elab: reading $(USBL_TOP) for latches, loops and drivers"
	$(call ELAB_CMD,$(USBL_TOP),$(USBL_F))
	@echo "elab: passed"

# Synthesize both tops, going on past a failed one and failing at the end
SYNTH_TOPS := lv_top $(USBL_TOP)

synth:
	@status=0; for top in $(SYNTH_TOPS); do \
		$(MAKE) --no-print-directory synth-top TOP=$$top || status=1; done; exit $$status

synth-top:
	@echo "synth: $(TOP) at full size, reports in $(SYNTH_DIR)"
	@mkdir -p $(SYNTH_DIR)
	$(SYNTH_CMD) 2> $(SYNTH_DIR)/synth.log || (grep -E '^(ERROR|Warning)' $(SYNTH_DIR)/synth.log; exit 1)

# Top-level testbench
tb: $(BUILD)/tb/Vlv_tb

$(BUILD)/tb/Vlv_tb: $(RTL_F) $(MACRO_F) dv/checkers/tdoa.f $(shell cat $(RTL_F) $(MACRO_F) 2>/dev/null | grep -v '^+') $(CHECKERS) $(TB_FILES) $(wildcard rtl/*.svh)
	@mkdir -p $(BUILD)
	@echo "tb: building the top-level testbench"
	$(VERILATOR_BUILD) --top-module lv_tb -Mdir $(BUILD)/tb -o Vlv_tb \
		-f $(RTL_F) -f $(MACRO_F) $(CHECKERS) $(TB_FILES) > $(BUILD)/tb.log 2>&1 \
		|| (tail -40 $(BUILD)/tb.log; exit 1)

# Levee-USBL top-level testbench
USBL_TB_LISTS := rtl/lv_usbl_top.f $(MACRO_F) dv/checkers/usbl.f dv/tb/lv_usbl_tb.f
USBL_TB_SOURCES = $(wildcard $(filter-out -% +%,$(shell cat $(USBL_TB_LISTS) 2>/dev/null)))

usbl-tb: $(BUILD)/usbl_tb/Vlv_usbl_tb

$(BUILD)/usbl_tb/Vlv_usbl_tb: $(USBL_TB_LISTS) $(USBL_TB_SOURCES) $(wildcard rtl/*.svh)
	@mkdir -p $(BUILD)
	@echo "usbl-tb: building the Levee-USBL top-level testbench"
	$(VERILATOR_BUILD) --top-module lv_tb -Mdir $(BUILD)/usbl_tb -o Vlv_usbl_tb \
		$(addprefix -f ,$(USBL_TB_LISTS)) > $(BUILD)/usbl_tb.log 2>&1 \
		|| (tail -40 $(BUILD)/usbl_tb.log; exit 1)

# Every self-checking test, built with coverage, its data kept in $(BUILD)/cov/data
test:
	$(PYTHON) dv/run_tests.py --jobs $(JOBS) --build $(BUILD)

# Mutation testing of every unit, each mutant against the test named in its row.
# The mutants share compiled objects through ccache when it is on the path.
MUTANT_UNITS ?= fpe corr detect assoc ingest ddc regs solve cordic unwrap dir usbl_regs regs_core fpe_seq

.PHONY: mutants mutants-prove
mutants:
	$(PYTHON) scripts/mutants.py run --units $(MUTANT_UNITS) --jobs $(JOBS)

mutants-prove:
	$(PYTHON) scripts/mutants.py prove --sizes proof

# Formal proofs at the proof parameters, up to JOBS tasks at a time
# Each prove task runs its base case and its induction side by side. The
# longest tasks are listed first, so that they start first.
SBY ?= sby
FORMAL_DIR := $(BUILD)/formal
FORMAL_JOBS ?= $(JOBS)
FORMAL_TIMEOUT ?= 900
FORMAL_TASKS := order:corr record:release record:prove queue:prove order:cover unwrap:prove \
	record:cover queue:cover window:phase window:prove direction:cover unwrap:cover order:ddc \
	order:ingest latency:prove latency:cover direction:prove
FORMAL_RUNS := $(subst :,.,$(FORMAL_TASKS))

.PHONY: formal
formal:
	@mkdir -p $(FORMAL_DIR)
	@rm -f $(FORMAL_DIR)/*.status
	@echo "formal: $(words $(FORMAL_TASKS)) tasks, up to $(FORMAL_JOBS) at a time"
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -k -j $(FORMAL_JOBS) $(addprefix formal-task-,$(FORMAL_RUNS)); \
	failed=0; \
	for run in $(FORMAL_RUNS); do \
		status=$$(cat $(FORMAL_DIR)/$$run.status 2>/dev/null || echo "NOT RUN"); \
		printf 'formal: %-18s %s\n' $$run "$$status"; \
		case "$$status" in PASS*) ;; *) failed=$$((failed + 1)) ;; esac; \
	done; \
	echo "formal: wall time $$(( $$(date +%s) - start )) s"; \
	if [ $$failed -ne 0 ]; then echo "formal: $$failed tasks did not pass"; exit 1; fi
	@echo "formal: passed"

# Sequential equivalence of lv_solve with the release 1.0 RTL, taken from git
SOLVE_RELEASE := c9fea596b0ab6f9bb2e7c3370ce1e0c4d134ff02
SOLVE_EQ_DIR := $(BUILD)/solve_eq
SOLVE_EQ_BUDGET ?= 1800
SOLVE_EQ_COMMON = $(1)/lv_pkg.sv $(1)/if/lv_geom_if.sv $(1)/if/lv_stream_if.sv $(1)/if/lv_fpe_if.sv
SOLVE_EQ_READ = read_slang -I $(1) $(call SOLVE_EQ_COMMON,$(1)) $(2) $(1)/lv_solve.sv \
	formal/lv_solve_ports.sv --top lv_solve_ports

.PHONY: solve-equivalence
solve-equivalence:
	@echo "solve-equivalence: lv_solve against release 1.0 ($(SOLVE_RELEASE))"
	rm -rf $(SOLVE_EQ_DIR)
	mkdir -p $(SOLVE_EQ_DIR)/release
	git archive $(SOLVE_RELEASE) rtl | tar -x -C $(SOLVE_EQ_DIR)/release
	@echo "solve-equivalence: writing both designs as AIGER"
	TMPDIR=/tmp yosys -q -l $(SOLVE_EQ_DIR)/release.log -p "$(call SOLVE_EQ_READ,$(SOLVE_EQ_DIR)/release/rtl); \
		script formal/solve_aiger.ys; write_aiger -zinit -symbols $(SOLVE_EQ_DIR)/release.aig" \
		> /dev/null & \
	TMPDIR=/tmp yosys -q -l $(SOLVE_EQ_DIR)/current.log -p "$(call SOLVE_EQ_READ,rtl,rtl/lv_fpe_seq.sv); \
		script formal/solve_aiger.ys; write_aiger -zinit -symbols $(SOLVE_EQ_DIR)/current.aig" \
		> /dev/null; \
	status=$$?; wait $$! || exit 1; exit $$status
	@echo "solve-equivalence: induction with dsec, budget $(SOLVE_EQ_BUDGET) s"
	TMPDIR=/tmp timeout $(SOLVE_EQ_BUDGET) yosys-abc \
		-c "dsec -v $(SOLVE_EQ_DIR)/release.aig $(SOLVE_EQ_DIR)/current.aig" > $(SOLVE_EQ_DIR)/dsec.log 2>&1 \
		|| (tail -5 $(SOLVE_EQ_DIR)/dsec.log; echo "solve-equivalence: dsec did not finish"; exit 1)
	@tail -3 $(SOLVE_EQ_DIR)/dsec.log
	@grep -q "^Networks are equivalent" $(SOLVE_EQ_DIR)/dsec.log \
		|| (echo "solve-equivalence: not proved"; exit 1)
	@echo "solve-equivalence: passed"

# One task. Only a DONE (PASS) line of SymbiYosys passes; a time-out, a
# failure, an undecided proof or a tool error writes its reason instead.
formal-task-%:
	@proof=$(word 1,$(subst ., ,$*)); task=$(word 2,$(subst ., ,$*)); \
	log=$(FORMAL_DIR)/$*.log; \
	echo "formal: $$proof $$task started"; \
	start=$$(date +%s); \
	timeout -k 30 $(FORMAL_TIMEOUT) $(SBY) -f formal/$$proof.sby -d $(FORMAL_DIR)/$${proof}_$$task $$task \
		> $$log 2>&1; rc=$$?; \
	took=$$(( $$(date +%s) - start )); \
	if [ $$rc -eq 124 ] || [ $$rc -eq 137 ]; then status="TIMEOUT after $$took s"; \
	elif [ $$rc -eq 0 ] && grep -q "DONE (PASS" $$log; then status="PASS in $$took s"; \
	else status="FAIL ($$(grep -ho 'DONE ([A-Z]*' $$log | tail -1 | cut -c7-), rc $$rc) after $$took s"; fi; \
	echo "$$status" > $(FORMAL_DIR)/$*.status; \
	echo "formal: $$proof $$task $$status, log in $$log"; \
	case "$$status" in PASS*) ;; *) tail -5 $$log; exit 1 ;; esac

# Levee-USBL properties in the four-state simulator at the proof parameters
PROP_SIM_SEEDS ?= 1 7
PROP_SIM_CYCLES ?= 80000

.PHONY: prop-sim
prop-sim:
	@mkdir -p $(BUILD)/prop_sim
	@for seed in $(PROP_SIM_SEEDS); do \
		log=$(BUILD)/prop_sim/seed_$$seed.log; \
		echo "prop-sim: seed $$seed, $(PROP_SIM_CYCLES) cycles"; \
		if ! $(call PROP_SIM_CMD,$$seed) > $$log 2>&1; then \
			grep -m 20 "ERROR\|rror" $$log; tail -5 $$log; echo "prop-sim: seed $$seed failed"; exit 1; \
		fi; \
		grep "prop-tb:" $$log | tail -6; \
	done
	@echo "prop-sim: passed"

# Cases too long for every run
test-long:
	$(PYTHON) dv/run_tests.py --jobs $(JOBS) --long --build $(BUILD)

# Line, branch and cover-point coverage from the data of the last make test
coverage:
	$(PYTHON) dv/coverage_report.py $(BUILD)/cov

clean:
	rm -rf $(BUILD)

# Unit testbenches
DETECT_SOURCES := rtl/lv_pkg.sv rtl/if/lv_cfg_if.sv rtl/if/lv_stream_if.sv rtl/lv_fifo.sv \
	rtl/ram/lv_ram_sp.sv rtl/sim/fakeram7_2048x39.sv rtl/sim/fakeram7_64x256.sv +incdir+rtl \
	rtl/lv_detect_pkg.sv rtl/lv_cordic.sv rtl/lv_detect_power.sv rtl/lv_detect_cross.sv \
	rtl/lv_detect_divider.sv rtl/lv_detect_update.sv rtl/lv_detect.sv dv/checkers/lv_detect_checker.sv \
	dv/checkers/lv_prop_window.sv dv/checkers/lv_detect_bind.sv dv/checkers/lv_fifo_checker.sv \
	dv/checkers/lv_fifo_bind.sv dv/checkers/lv_ram_checker.sv dv/checkers/lv_ram_bind.sv \
	dv/checkers/lv_cordic_checker.sv dv/checkers/lv_cordic_bind.sv dv/unit/detect/lv_detect_tb.sv

.PHONY: unit-detect-full unit-detect-proof unit-fpe

unit-detect-full unit-detect-proof: unit-detect-%:
	@echo "detect: $* size"
	$(PYTHON) dv/unit/detect/detect_cases.py --out $(BUILD)/detect/$* \
		$(if $(filter proof,$*),--n-ch 2 --n-codes 2)
	$(VERILATOR_BUILD) --top-module lv_detect_tb -Mdir $(BUILD)/detect/$*/obj -o Vtb \
		$(if $(filter proof,$*),-GN_CH=2 -GN_CODES=2) $(DETECT_SOURCES) \
		> $(BUILD)/detect/$*/build.log 2>&1 || (tail -30 $(BUILD)/detect/$*/build.log; exit 1)
	$(BUILD)/detect/$*/obj/Vtb +stim=$(BUILD)/detect/$*/stim.txt \
		+expect=$(BUILD)/detect/$*/expect.txt +verilator+rand+reset+2 \
		$(if $(COVERAGE_DIR),+verilator+coverage+file+$(COVERAGE_DIR)/detect_$*.dat)

unit-fpe:
	$(MAKE) --no-print-directory -C dv/unit/fpe test JOBS=$(JOBS)

.PHONY: unit-corr
unit-corr:
	$(PYTHON) dv/unit/corr/run.py --jobs $(JOBS) --build $(BUILD)/corr

# Float64 study of the arrival bias and the DDC filter trade
.PHONY: bias-study
bias-study:
	PYTHONPATH=dv/model $(PYTHON) -m lvmodel.bias --study 64

# Float64 study of first-path selection under a stronger echo
.PHONY: multipath-study
multipath-study:
	PYTHONPATH=dv/model $(PYTHON) -m lvmodel.multipath --phases 16 --delays 9 --jobs $(JOBS)

# Generated tables match their generators
.PHONY: check-tables
check-tables:
	@mkdir -p $(BUILD)/tables
	$(PYTHON) scripts/gen_ddc_tables.py --check
	$(PYTHON) scripts/gen_cordic_table.py --check
	$(PYTHON) scripts/lv_asm.py --rom $(BUILD)/tables/lv_solve_rom.svh
	cmp $(BUILD)/tables/lv_solve_rom.svh rtl/lv_solve_rom.svh
	$(PYTHON) scripts/lv_usbl_dir_asm.py --rom $(BUILD)/tables/lv_usbl_dir_rom.svh
	cmp $(BUILD)/tables/lv_usbl_dir_rom.svh rtl/lv_usbl_dir_rom.svh
	@echo "check-tables: generated tables match"

.PHONY: unit-solver-program
unit-solver-program:
	$(PYTHON) scripts/lv_asm.py --check

# Solver against the model, engine write by engine write
SOLVE_SOURCES := rtl/lv_pkg.sv rtl/if/lv_geom_if.sv rtl/if/lv_stream_if.sv rtl/if/lv_fpe_if.sv \
	+incdir+rtl $(addprefix rtl/,$(shell cat rtl/lv_fpe.f)) rtl/lv_fpe_seq.sv rtl/lv_solve.sv \
	dv/checkers/lv_fpe_checker.sv dv/checkers/lv_solve_checker.sv dv/checkers/lv_prop_latency.sv \
	dv/checkers/lv_fpe_bind.sv dv/checkers/lv_solve_bind.sv +incdir+dv/unit/solve \
	dv/unit/solve/lv_solve_tb.sv

.PHONY: unit-solve solver-check
unit-solve:
	@mkdir -p $(BUILD)/solve
	$(PYTHON) dv/unit/solve/solve_cases.py --out $(BUILD)/solve
	$(VERILATOR_BUILD) --top-module lv_solve_tb -Mdir $(BUILD)/solve/obj -o Vtb $(SOLVE_SOURCES) \
		> $(BUILD)/solve/build.log 2>&1 || (tail -30 $(BUILD)/solve/build.log; exit 1)
	$(BUILD)/solve/obj/Vtb +stim=$(BUILD)/solve/stim.txt +expect=$(BUILD)/solve/expect.txt \
		+verilator+rand+reset+2 $(if $(COVERAGE_DIR),+verilator+coverage+file+$(COVERAGE_DIR)/solve.dat)
	$(PYTHON) dv/unit/solve/solve_cases.py --out $(BUILD)/solve --verdict

# Random, moved and near-singular fields through the operation list, outside continuous integration
solver-check:
	PYTHONPATH=dv/model $(PYTHON) -m lvmodel.solver_study --fixes 20000 --five 5000 --near 1200 --jobs $(JOBS)

.PHONY: unit-assoc-full unit-assoc-proof
unit-assoc-full unit-assoc-proof: unit-assoc-%:
	@mkdir -p $(BUILD)/assoc/$*
	$(VERILATOR_BUILD) --top-module lv_assoc_tb -Mdir $(BUILD)/assoc/$* -o Vtb \
		$(if $(filter proof,$*),-GN_CH=2 -GN_CODES=2,-GN_CH=8 -GN_CODES=8) \
		-f dv/unit/assoc/lv_assoc_tb.f > $(BUILD)/assoc/$*/build.log 2>&1 \
		|| (tail -30 $(BUILD)/assoc/$*/build.log; exit 1)
	$(BUILD)/assoc/$*/Vtb +verilator+rand+reset+2 \
		$(if $(COVERAGE_DIR),+verilator+coverage+file+$(COVERAGE_DIR)/assoc_$*.dat)

# Layout of each unit of TOP at full size
PNR_DIR = $(BUILD)/pnr/$(TOP)
PNR_TDOA_UNITS := ingest ddc corr detect assoc fpe solve regs
PNR_USBL_UNITS := ingest ddc corr cordic detect assoc usbl_unwrap fpe usbl_dir usbl_regs
PNR_ALL_UNITS = $(if $(filter $(USBL_TOP),$(TOP)),$(PNR_USBL_UNITS),$(PNR_TDOA_UNITS))
PNR_UNITS ?= $(PNR_ALL_UNITS)
PNR_CORES ?= 4
PNR_TARGETS := $(addprefix pnr-,$(sort $(PNR_TDOA_UNITS) $(PNR_USBL_UNITS)))

# Units laid out first and placed as blocks inside another unit, which also
# get the abstract views that the other unit reads
PNR_BLOCKS_detect = $(if $(filter $(USBL_TOP),$(TOP)),cordic)
PNR_BLOCK_UNITS = $(foreach unit,$(PNR_ALL_UNITS),$(PNR_BLOCKS_$(unit)))

# Units that take a type parameter in their top, which the equivalence proof
# cannot compare at their ports, so that each proof takes them whole
PNR_UNBOXED = $(if $(filter $(USBL_TOP),$(TOP)),detect assoc)

PNR_TOPS := lv_top $(USBL_TOP)

.PHONY: pnr pnr-top pnr-synth pnr-check pnr-equivalence $(PNR_TARGETS)

# Lay out both tops, going on past a failed one and failing at the end
pnr:
	@status=0; for top in $(PNR_TOPS); do \
		$(MAKE) --no-print-directory pnr-top TOP=$$top || status=1; done; exit $$status

# Lay out, check and prove every unit of TOP. A flow that stops leaves its
# reports missing, which the check then fails on, so the other units go on.
pnr-top: pnr-synth
	@status=0; for unit in $(PNR_UNITS); do $(MAKE) --no-print-directory pnr-$$unit || status=1; done; \
		$(MAKE) --no-print-directory pnr-check || status=1; \
		$(MAKE) --no-print-directory pnr-equivalence || status=1; exit $$status

# Synthesize with the units kept and split them apart
pnr-synth:
	@echo "pnr: synthesizing $(TOP) with its units kept"
	@rm -rf $(PNR_DIR)/synth && mkdir -p $(PNR_DIR)/synth
	$(PNR_SYNTH_CMD) > $(PNR_DIR)/synth/synth.log 2>&1 || (tail -20 $(PNR_DIR)/synth/synth.log; exit 1)
	$(PYTHON) syn/split_netlist.py $(PNR_DIR)/synth/$(TOP).v $(PNR_DIR)/units $(TOP) \
		$(addprefix lv_,$(PNR_ALL_UNITS))

# Place and route one unit from the split netlist
$(PNR_TARGETS): pnr-%:
	@echo "pnr: placing and routing lv_$* on $(PNR_CORES) cores"
	@rm -rf $(PNR_DIR)/flow/$* && mkdir -p $(PNR_DIR)/flow/$*
	$(MAKE) --no-print-directory -C $(PNR_DIR)/flow/$* -f $(FLOW_HOME)/Makefile \
		DESIGN_CONFIG=$(abspath syn/config.mk) UNIT=$* UNIT_NETLIST_DIR=$(abspath $(PNR_DIR)/units) \
		WORK_HOME=$(abspath $(PNR_DIR)/flow/$*) NUM_CORES=$(PNR_CORES) $(PNR_FLOW_VARS) \
		UNIT_BLOCKS="$(PNR_BLOCKS_$*)" UNIT_FLOW_DIR=$(abspath $(PNR_DIR)/flow) \
		$(if $(filter $*,$(PNR_BLOCK_UNITS)),UNIT_AS_BLOCK=1 all generate_abstract) \
		> $(PNR_DIR)/flow/$*/flow.log 2>&1 || (tail -30 $(PNR_DIR)/flow/$*/flow.log; exit 1)
	@echo "pnr: lv_$* routed"

# Read the sign-off figures of every unit laid out
pnr-check:
	$(PYTHON) syn/check_layout.py --flow $(PNR_DIR)/flow --summary $(PNR_DIR)/layout_summary.txt $(PNR_UNITS)

# Prove each routed unit equal to its RTL
pnr-equivalence:
	$(EQ_CMD) $(PNR_UNITS)

# Synthesized full-size netlists of both tops with the cell models of the
# platform, each under a wrapper that takes the parameters of its top. The
# netlist targets run on both, and each recipe below names its top by $*.
NETLIST_DIR := $(BUILD)/netlist
NETLIST_TOPS := lv_top $(USBL_TOP)
CELL_MODELS := $(addprefix $(FLOW_HOME)/platforms/asap7/verilog/stdcell/, \
	asap7sc7p5t_AO_RVT_TT_201020.v asap7sc7p5t_INVBUF_RVT_TT_201020.v asap7sc7p5t_OA_RVT_TT_201020.v \
	asap7sc7p5t_SEQ_RVT_TT_220101.v asap7sc7p5t_SIMPLE_RVT_TT_201020.v empty.v)
NETLIST_SOURCES = rtl/lv_pkg.sv $(NETLIST_PKGS_$*) $(MACRO_MODELS) $(CELL_MODELS) $(NETLIST_DIR)/$*_gates.v \
	syn/netlist/lv_gates_wrapper.sv
NETLIST_TB_FILES = +define+LV_TB_NETLIST $(filter-out dv/tb/lv_tb_trace.sv dv/tb/lv_tb_queue.sv,$(NETLIST_TB_$*))

# Case, model and testbench of each top
NETLIST_CASE ?= netlist_ping
USBL_NETLIST_CASE ?= usbl_ping_3d
NETLIST_CASE_lv_top = $(NETLIST_CASE)
NETLIST_CASE_$(USBL_TOP) = $(USBL_NETLIST_CASE)
NETLIST_MODEL_lv_top := cases
NETLIST_MODEL_$(USBL_TOP) := usbl_cases
NETLIST_CHECK_lv_top := check
NETLIST_CHECK_$(USBL_TOP) := usbl_check
NETLIST_PKGS_$(USBL_TOP) := rtl/lv_usbl_pkg.sv
NETLIST_TB_lv_top = $(TB_FILES)
NETLIST_TB_$(USBL_TOP) = $(filter-out +%,$(shell cat dv/tb/lv_usbl_tb.f))
NETLIST_DEFINES_$(USBL_TOP) := LV_USBL_TB

.PHONY: netlist-test netlist-reset $(addprefix netlist-test-,$(NETLIST_TOPS)) \
	$(addprefix netlist-reset-,$(NETLIST_TOPS))

# Rename each top of the layout synthesis for its wrapper
$(foreach top,$(NETLIST_TOPS),$(eval $(NETLIST_DIR)/$(top)_gates.v: $(BUILD)/pnr/$(top)/synth/$(top).v))

$(NETLIST_DIR)/%_gates.v:
	@mkdir -p $(NETLIST_DIR)
	sed 's/^module $*(/module $*_gates(/' $^ > $@

$(foreach top,$(NETLIST_TOPS),$(BUILD)/pnr/$(top)/synth/$(top).v):
	$(MAKE) --no-print-directory pnr-synth TOP=$(notdir $(basename $@))

netlist-test: $(addprefix netlist-test-,$(NETLIST_TOPS))
netlist-reset: $(addprefix netlist-reset-,$(NETLIST_TOPS))

# Replay one top-level case on the netlist and check it with the model
$(addprefix netlist-test-,$(NETLIST_TOPS)): netlist-test-%: $(NETLIST_DIR)/%_gates.v
	@echo "netlist-test: writing $(NETLIST_CASE_$*) for $*"
	PYTHONPATH=dv/model $(PYTHON) -m lvmodel.$(NETLIST_MODEL_$*) --case $(NETLIST_CASE_$*) \
		--out $(NETLIST_DIR)/cases/$(NETLIST_CASE_$*)
	@echo "netlist-test: running $(NETLIST_CASE_$*) on the $* netlist"
	$(NETLIST_TEST_CMD)
	PYTHONPATH=dv/model $(PYTHON) -m lvmodel.$(NETLIST_CHECK_$*) --netlist $(NETLIST_DIR)/cases/$(NETLIST_CASE_$*)

# Start the netlist from unknown state and check its control outputs
$(addprefix netlist-reset-,$(NETLIST_TOPS)): netlist-reset-%: $(NETLIST_DIR)/%_gates.v
	@echo "netlist-reset: four-state run of the $* netlist from unknown state"
	$(NETLIST_RESET_CMD)

# CORDIC phase unit
CORDIC_SOURCES := rtl/lv_pkg.sv +incdir+rtl rtl/lv_cordic.sv dv/checkers/lv_cordic_checker.sv \
	dv/checkers/lv_cordic_bind.sv dv/unit/cordic/lv_cordic_tb.sv

.PHONY: unit-cordic unit-cordic-4state
unit-cordic:
	@mkdir -p $(BUILD)/cordic
	@echo "cordic: writing vectors"
	$(PYTHON) dv/unit/cordic/gen_vectors.py --out $(BUILD)/cordic
	$(VERILATOR_BUILD) --top-module lv_cordic_tb -Mdir $(BUILD)/cordic/obj -o Vtb $(CORDIC_SOURCES) \
		> $(BUILD)/cordic/build.log 2>&1 || (tail -30 $(BUILD)/cordic/build.log; exit 1)
	$(BUILD)/cordic/obj/Vtb +vectors=$(BUILD)/cordic/vectors.txt +verilator+rand+reset+2 \
		$(if $(COVERAGE_DIR),+verilator+coverage+file+$(COVERAGE_DIR)/cordic.dat)
	@for size in full proof; do \
		out=$(BUILD)/cordic/detect_$$size; \
		sizes=$$([ $$size = proof ] && echo "-GN_CH=2 -GN_CODES=2"); \
		echo "cordic: detector phase build, $$size size"; \
		mkdir -p $$out; \
		$(PYTHON) dv/unit/detect/detect_cases.py --out $$out \
			$$([ $$size = proof ] && echo "--n-ch 2 --n-codes 2") || exit 1; \
		$(VERILATOR_BUILD) --top-module lv_detect_tb -Mdir $$out/obj -o Vtb -GPHASE=1 $$sizes \
			$(DETECT_SOURCES) > $$out/build.log 2>&1 || { tail -30 $$out/build.log; exit 1; }; \
		$$out/obj/Vtb +stim=$$out/stim.txt +expect=$$out/expect.txt +verilator+rand+reset+2 \
			$(if $(COVERAGE_DIR),+verilator+coverage+file+$(COVERAGE_DIR)/cordic_detect_$$size.dat) \
			|| exit 1; \
	done

# The same bench in the four-state simulator, on the vectors of unit-cordic
# (CORDIC_RANDOM sets the number of random vectors)
CORDIC_SIM4_DIR := $(BUILD)/cordic_4state

unit-cordic-4state:
	@mkdir -p $(CORDIC_SIM4_DIR)
	@echo "cordic: writing vectors"
	$(PYTHON) dv/unit/cordic/gen_vectors.py --out $(CORDIC_SIM4_DIR) \
		$(if $(CORDIC_RANDOM),--random $(CORDIC_RANDOM))
	@echo "cordic: four-state run"
	$(CORDIC_SIM4_CMD)

# Unwrap unit, full and proof size, against the unwrap model
.PHONY: unit-unwrap unit-unwrap-full unit-unwrap-proof
unit-unwrap: unit-unwrap-full unit-unwrap-proof

unit-unwrap-full unit-unwrap-proof: unit-unwrap-%:
	@mkdir -p $(BUILD)/unwrap/$*
	$(PYTHON) dv/unit/unwrap/unwrap_cases.py --out $(BUILD)/unwrap/$* \
		--channels $(if $(filter proof,$*),2,8)
	$(VERILATOR_BUILD) --top-module lv_usbl_unwrap_tb -Mdir $(BUILD)/unwrap/$*/obj -o Vtb \
		$(if $(filter proof,$*),-GN_CH=2,-GN_CH=8) \
		-f dv/unit/unwrap/lv_usbl_unwrap_tb.f > $(BUILD)/unwrap/$*/build.log 2>&1 \
		|| (tail -30 $(BUILD)/unwrap/$*/build.log; exit 1)
	$(BUILD)/unwrap/$*/obj/Vtb +stim=$(BUILD)/unwrap/$*/stim.txt +expect=$(BUILD)/unwrap/$*/expect.txt \
		+verilator+rand+reset+2 \
		$(if $(COVERAGE_DIR),+verilator+coverage+file+$(COVERAGE_DIR)/unwrap$(if $(filter proof,$*),_proof).dat)

# Direction solve (lv_usbl_dir)
DIR_SOURCES := rtl/lv_pkg.sv rtl/lv_usbl_pkg.sv rtl/if/lv_cfg_if.sv rtl/if/lv_usbl_cfg_if.sv \
	rtl/if/lv_geom_if.sv rtl/if/lv_stream_if.sv rtl/if/lv_fpe_if.sv \
	+incdir+rtl $(addprefix rtl/,$(shell cat rtl/lv_fpe.f)) rtl/lv_fpe_seq.sv rtl/lv_usbl_dir.sv \
	dv/checkers/lv_fpe_checker.sv dv/checkers/lv_usbl_dir_checker.sv \
	dv/checkers/lv_fpe_bind.sv dv/checkers/lv_usbl_dir_bind.sv +incdir+dv/unit/solve \
	dv/unit/dir/lv_usbl_dir_tb.sv

.PHONY: unit-dir unit-dir-program
unit-dir:
	@mkdir -p $(BUILD)/dir
	$(PYTHON) dv/unit/dir/dir_cases.py --out $(BUILD)/dir
	$(VERILATOR_BUILD) --top-module lv_usbl_dir_tb -Mdir $(BUILD)/dir/obj -o Vtb $(DIR_SOURCES) \
		> $(BUILD)/dir/build.log 2>&1 || (tail -30 $(BUILD)/dir/build.log; exit 1)
	$(BUILD)/dir/obj/Vtb +stim=$(BUILD)/dir/stim.txt +expect=$(BUILD)/dir/expect.txt \
		+verilator+rand+reset+2 $(if $(COVERAGE_DIR),+verilator+coverage+file+$(COVERAGE_DIR)/dir.dat)
	$(PYTHON) dv/unit/dir/dir_cases.py --out $(BUILD)/dir --verdict

unit-dir-program:
	$(PYTHON) dv/unit/dir/dir_program.py --arrays 2000 --sweep 6 --jobs $(JOBS)

# Levee-USBL limits study
.PHONY: usbl-limits-study
usbl-limits-study:
	@mkdir -p $(BUILD)
	PYTHONPATH=dv/model $(PYTHON) -m lvmodel.usbl_limits --jobs 4 --out $(BUILD)/usbl_limits.json

# Association unit, phase build
.PHONY: unit-assoc-phase unit-assoc-phase-full unit-assoc-phase-proof
unit-assoc-phase: unit-assoc-phase-full unit-assoc-phase-proof

unit-assoc-phase-full unit-assoc-phase-proof: unit-assoc-phase-%:
	@mkdir -p $(BUILD)/assoc_phase/$*
	$(VERILATOR_BUILD) --top-module lv_assoc_phase_tb -Mdir $(BUILD)/assoc_phase/$* -o Vtb \
		$(if $(filter proof,$*),-GN_CH=2 -GN_CODES=2,-GN_CH=8 -GN_CODES=8) \
		-f dv/unit/assoc/lv_assoc_phase_tb.f > $(BUILD)/assoc_phase/$*/build.log 2>&1 \
		|| (tail -30 $(BUILD)/assoc_phase/$*/build.log; exit 1)
	$(BUILD)/assoc_phase/$*/Vtb +verilator+rand+reset+2 \
		$(if $(COVERAGE_DIR),+verilator+coverage+file+$(COVERAGE_DIR)/assoc_phase_$*.dat)

# Run starts on every decimation phase, at the proof size with the checkers bound
.PHONY: unit-run-start
unit-run-start:
	@mkdir -p $(BUILD)/run_start
	@echo "run-start: building lv_top at the proof size"
	$(VERILATOR_BUILD) --top-module lv_run_start_tb -Mdir $(BUILD)/run_start -o Vtb $(PROOF_PARAMS) \
		-f dv/unit/run_start/lv_run_start_tb.f > $(BUILD)/run_start/build.log 2>&1 \
		|| (tail -30 $(BUILD)/run_start/build.log; exit 1)
	$(BUILD)/run_start/Vtb +verilator+rand+reset+2 \
		$(if $(COVERAGE_DIR),+verilator+coverage+file+$(COVERAGE_DIR)/run_start.dat)
