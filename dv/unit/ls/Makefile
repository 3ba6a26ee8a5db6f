ROOT      ?= $(abspath ../../..)
BUILD_DIR ?= $(ROOT)/build/ls
PKG       ?= $(ROOT)/rtl/omp_pkg.sv
CASES     := $(ROOT)/dv/tests/cases
BUILDS    ?= 0 3 4
SEEDS     ?= 1 2
PLUSARGS  ?=
BUILD_JOBS ?= 2
# A run takes seconds, so the C++ is compiled without optimization.
OPT_FLAGS ?= -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

FP32_SRCS := $(PKG) \
	$(ROOT)/rtl/omp_lzc.sv \
	$(ROOT)/rtl/omp_fp32_fma.sv \
	$(ROOT)/rtl/omp_fp32_from_int.sv \
	$(ROOT)/rtl/omp_rsqrt_table.sv \
	$(ROOT)/rtl/omp_fp32_rsqrt.sv
LS_SRCS := $(FP32_SRCS) \
	$(ROOT)/rtl/omp_ram_sp.sv \
	$(ROOT)/rtl/omp_secded_enc.sv \
	$(ROOT)/rtl/omp_secded_dec.sv \
	$(ROOT)/rtl/omp_ls_backsub.sv \
	$(ROOT)/rtl/omp_ls.sv

VERILATOR_FLAGS := --binary --timing --assert -j $(BUILD_JOBS) $(OPT_FLAGS) -Wno-fatal -Wno-lint -Wno-style \
	--x-assign unique --x-initial unique --timescale 1ns/1ps

FP32_BIN := $(BUILD_DIR)/tb_fp32/Vtb_omp_fp32
LS_BINS := $(foreach b,$(BUILDS),$(BUILD_DIR)/tb_ls_build$(b)/Vtb_omp_ls)


.PHONY: test build vectors check-vectors table
test: check-vectors build
	@status=0; \
	for s in $(SEEDS); do \
	  echo "== fp32 seed $$s"; \
	  $(FP32_BIN) +cases=$(CASES)/fp32 +verilator+seed+$$s +verilator+rand+reset+2 $(PLUSARGS) \
	    > $(BUILD_DIR)/fp32_s$$s.log 2>&1 || status=1; \
	  grep -E "passed|FAIL|Error|Fatal" $(BUILD_DIR)/fp32_s$$s.log | head -n 5; \
	  grep -q "^[0-9]* passed, 0 failed" $(BUILD_DIR)/fp32_s$$s.log || status=1; \
	done; \
	for b in $(BUILDS); do for s in $(SEEDS); do \
	  k=$$([ $$b = 3 ] && echo 8 || echo 32); \
	  echo "== ls build $$b seed $$s"; \
	  $(BUILD_DIR)/tb_ls_build$$b/Vtb_omp_ls +cases=$(CASES)/ls/backsub_k$$k.txt \
	    +verilator+seed+$$s +verilator+rand+reset+2 $(PLUSARGS) > $(BUILD_DIR)/ls_b$${b}_s$$s.log 2>&1 || status=1; \
	  grep -E "passed|FAIL|Error|Fatal" $(BUILD_DIR)/ls_b$${b}_s$$s.log | head -n 5; \
	  grep -q "^[0-9]* passed, 0 failed" $(BUILD_DIR)/ls_b$${b}_s$$s.log || status=1; \
	done; done; \
	exit $$status

build: $(FP32_BIN) $(LS_BINS)

$(FP32_BIN): $(FP32_SRCS) tb_omp_fp32.sv
	@mkdir -p $(@D)
	verilator $(VERILATOR_FLAGS) --top-module tb_omp_fp32 -Mdir $(@D) $^ \
	  > $(@D)/build.log 2>&1 || (cat $(@D)/build.log; exit 1)

$(BUILD_DIR)/tb_ls_build%/Vtb_omp_ls: $(LS_SRCS) tb_omp_ls.sv
	@mkdir -p $(@D)
	verilator $(VERILATOR_FLAGS) --top-module tb_omp_ls -GBuild=$* -Mdir $(@D) $^ \
	  > $(@D)/build.log 2>&1 || (cat $(@D)/build.log; exit 1)

# The committed case files and seed table must match what their scripts write now.
check-vectors:
	@mkdir -p $(BUILD_DIR)/regen
	python3 gen_fp32_vectors.py --out $(BUILD_DIR)/regen
	diff -r $(BUILD_DIR)/regen/fp32 $(CASES)/fp32
	diff -r $(BUILD_DIR)/regen/ls $(CASES)/ls
	python3 $(ROOT)/rtl/gen/gen_rsqrt_table.py $(BUILD_DIR)/regen/omp_rsqrt_table.sv
	diff $(BUILD_DIR)/regen/omp_rsqrt_table.sv $(ROOT)/rtl/omp_rsqrt_table.sv

vectors:
	python3 gen_fp32_vectors.py

table:
	python3 $(ROOT)/rtl/gen/gen_rsqrt_table.py
