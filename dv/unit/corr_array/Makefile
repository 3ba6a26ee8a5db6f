ROOT      ?= $(abspath ../../..)
BUILD_DIR ?= $(ROOT)/build/corr
PKG       ?= $(ROOT)/rtl/omp_pkg.sv
BUILDS    ?= 0 1 2
SEEDS     ?= 1 2 3
PLUSARGS  ?=
BUILD_JOBS ?= 2
# A run takes seconds, so the C++ is compiled without optimization. Verilator would join
# its 90 or so files into one per build job, and those two files took most of the build.
OPT_FLAGS ?= --output-groups 0 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

RTL_SRCS := $(PKG) \
	$(ROOT)/rtl/omp_lane.sv \
	$(ROOT)/rtl/omp_adder_tree.sv \
	$(ROOT)/rtl/omp_argmax_tree.sv \
	$(ROOT)/rtl/omp_corr_array.sv
TB_SRCS := omp_corr_array_tb.sv

VERILATOR_FLAGS := --binary --timing --assert -j $(BUILD_JOBS) $(OPT_FLAGS) \
	--x-assign unique --x-initial unique --timescale 1ns/1ps --top-module omp_corr_array_tb

BINS := $(foreach b,$(BUILDS),$(BUILD_DIR)/tb_build$(b)/Vomp_corr_array_tb)

.PHONY: test build
test: build
	@status=0; \
	for b in $(BUILDS); do for s in $(SEEDS); do \
	  echo "== build $$b seed $$s"; \
	  $(BUILD_DIR)/tb_build$$b/Vomp_corr_array_tb +seed=$$s +verilator+seed+$$s \
	    +verilator+rand+reset+2 $(PLUSARGS) > $(BUILD_DIR)/run_b$${b}_s$${s}.log 2>&1 || status=1; \
	  grep -E "passed|FAIL|Error|Fatal" $(BUILD_DIR)/run_b$${b}_s$${s}.log | head -n 8; \
	  grep -q "^[0-9]* passed, 0 failed" $(BUILD_DIR)/run_b$${b}_s$${s}.log || status=1; \
	done; done; \
	exit $$status

build: $(BINS)

$(BUILD_DIR)/tb_build%/Vomp_corr_array_tb: $(RTL_SRCS) $(TB_SRCS)
	mkdir -p $(BUILD_DIR)
	verilator $(VERILATOR_FLAGS) -GBuild=$* -Mdir $(BUILD_DIR)/tb_build$* $(RTL_SRCS) $(TB_SRCS) \
	  > $(BUILD_DIR)/build$*.log 2>&1 || (cat $(BUILD_DIR)/build$*.log; exit 1)
