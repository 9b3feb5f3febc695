# Floating-point engine unit test

HERE := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
ROOT := $(abspath $(HERE)/../../..)
BUILD := $(ROOT)/build/fpe

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c

SEED ?= 1
PYTHON ?= python3
VERILATOR ?= verilator
SLANG ?= slang
JOBS ?= 4

VECTORS := $(BUILD)/vectors-$(SEED)
OBJ := $(BUILD)/obj

PKG := $(ROOT)/rtl/lv_pkg.sv
FPE_IF ?= $(ROOT)/rtl/if/lv_fpe_if.sv
RTL := $(addprefix $(ROOT)/rtl/,$(shell cat $(ROOT)/rtl/lv_fpe.f))
DV := $(ROOT)/dv/checkers/lv_fpe_checker.sv $(ROOT)/dv/checkers/lv_fpe_bind.sv $(HERE)tb_lv_fpe.sv
SOURCES := $(PKG) $(FPE_IF) $(RTL) $(DV)
LINT_CONFIG := $(HERE)lint.vlt

.PHONY: test lint vectors clean

test: $(OBJ)/Vtb_lv_fpe $(VECTORS)/main.hex
	@echo "fpe: running the testbench, seed $(SEED)"
	$(OBJ)/Vtb_lv_fpe +verilator+seed+$(SEED) +verilator+rand+reset+2 \
	  +main=$(VECTORS)/main.hex +div=$(VECTORS)/div.hex +sqrt=$(VECTORS)/sqrt.hex \
	  $(if $(COVERAGE_DIR),+verilator+coverage+file+$(COVERAGE_DIR)/fpe.dat) \
	  | tee $(BUILD)/test-$(SEED).log
	@grep -q "^[0-9]* passed, 0 failed$$" $(BUILD)/test-$(SEED).log

vectors: $(VECTORS)/main.hex

$(VECTORS)/main.hex: $(HERE)gen_vectors.py
	@echo "fpe: writing vectors, seed $(SEED)"
	$(PYTHON) $< --out $(VECTORS) --seed $(SEED)

$(OBJ)/Vtb_lv_fpe: $(SOURCES) $(LINT_CONFIG)
	@mkdir -p $(BUILD)
	@echo "fpe: building the testbench"
	$(VERILATOR) --binary --timing --assert -Wall -j $(JOBS) $(COVERAGE_FLAGS) \
	  --x-assign unique --x-initial unique $(or $(VERILATOR_CPP_OPT),-CFLAGS -O2) \
	  --top-module tb_lv_fpe --Mdir $(OBJ) $(LINT_CONFIG) $(SOURCES)

lint:
	@echo "fpe: lint with verilator -Wall"
	$(VERILATOR) --lint-only -Wall --timing --top-module tb_lv_fpe $(LINT_CONFIG) $(SOURCES)
	@echo "fpe: lint with slang"
	$(SLANG) --top tb_lv_fpe $(SOURCES)

clean:
	rm -rf $(BUILD)
