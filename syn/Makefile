SHELL := /bin/bash

SYN_DIR   := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
ROOT      := $(patsubst %/,%,$(dir $(SYN_DIR)))
WORK      ?= $(ROOT)/build/syn
FLOW_HOME ?= /opt/orfs/flow
BUILD     ?= 0
UNIT      ?=
NICE      ?=
FLOW_ARGS ?=
VARIANT   ?= build$(BUILD)

# Variables given to this make stay out of the flow's own command line, which it re-splits.
MAKEOVERRIDES :=

SECTIONS := 'cells' 'setup WC' 'worst setup paths WC' 'worst register paths WC' \
	'worst setup path detail WC' 'hold BC' 'end'

# SAT-based resource sharing did not finish on the full design in 45 minutes, so the
# flow's own synthesis script runs with SHARE off, from a copy made in the work folder.
SYNTH_SCRIPT := $(WORK)/synth_noshare.tcl

FLOW = cd $(WORK) && $(NICE) $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(SYN_DIR)/config.mk WORK_HOME=$(WORK) FLOW_VARIANT=$(VARIANT) \
	SYNTH_SCRIPT=$(SYNTH_SCRIPT) \
	$(if $(filter-out 0,$(BUILD)),VERILOG_TOP_PARAMS='Cfg omp_pkg::build_cfg($(BUILD))') $(FLOW_ARGS)

.PHONY: synth synth-unit ram-check clean

# SYNTHESIS AND TIMING
# $(1) is the top module. The report must hold every section, or the run counts as failed.
define synth_run
	@mkdir -p $(WORK)
	@sed -e 's/^\(\s*\)synth -run :fine$$/\1synth -noshare -run :fine/' \
	  $(FLOW_HOME)/scripts/synth.tcl > $(SYNTH_SCRIPT)
	@grep -q 'synth -noshare -run :fine' $(SYNTH_SCRIPT) \
	  || { echo "the flow's synth.tcl changed, SHARE could not be switched off"; exit 1; }
	@echo "== synthesis of $(1), build $(BUILD), logs in $(WORK)/logs/asap7/$(1)/$(VARIANT)"
	@$(FLOW) DESIGN_NAME=$(1) synth > $(WORK)/synth_$(1)_$(VARIANT).log 2>&1 \
	  || { tail -n 30 $(WORK)/synth_$(1)_$(VARIANT).log; exit 1; }
	@rm -f $(WORK)/reports/asap7/$(1)/$(VARIANT)/omp_synth.rpt
	@$(FLOW) DESIGN_NAME=$(1) RUN_SCRIPT=$(SYN_DIR)/report.tcl RUN_LOG_NAME_STEM=omp_report run \
	  > $(WORK)/report_$(1)_$(VARIANT).log 2>&1 \
	  || { tail -n 30 $(WORK)/report_$(1)_$(VARIANT).log; exit 1; }
	@rpt=$(WORK)/reports/asap7/$(1)/$(VARIANT)/omp_synth.rpt; \
	  status=0; for s in $(SECTIONS); do \
	    grep -qx "== $$s" $$rpt 2>/dev/null || { echo "missing report section: $$s"; status=1; }; \
	  done; \
	  [ $$status = 0 ] || { tail -n 30 $(WORK)/report_$(1)_$(VARIANT).log; exit 1; }; \
	  awk '/^== worst setup path detail/ { skip = 1 } /^== hold/ { skip = 0 } \
	    /^== / { lines = 0 } !skip && lines++ < 14' $$rpt; \
	  echo "report: $$rpt"
endef

synth:
	$(call synth_run,omp_top)

synth-unit:
	@[ -n "$(UNIT)" ] || { echo "usage: make synth-unit UNIT=<module> [BUILD=<n>]"; exit 1; }
	$(call synth_run,$(UNIT))

# MACRO RAM CHECK
# The RAM wrappers in their synthesis view, on the macro models, against a plain array.
ram-check:
	@mkdir -p $(WORK)/ram_check
	iverilog -g2012 -DSYNTHESIS -s omp_ram_check_top -o $(WORK)/ram_check/sim \
	  $(SYN_DIR)/check/omp_ram_check.sv $(SYN_DIR)/check/omp_ram_check_top.sv \
	  $(ROOT)/rtl/omp_ram_macro.sv $(ROOT)/rtl/omp_ram_2p.sv \
	  $(addprefix $(ROOT)/,$(shell cat $(SYN_DIR)/models/models.f))
	@vvp -n $(WORK)/ram_check/sim | tee $(WORK)/ram_check/sim.log | tail -n 6
	@grep -qE '^[0-9]+ passed, 0 failed$$' $(WORK)/ram_check/sim.log

# PLACE AND ROUTE
# The block is laid out unit by unit. Units past about 40,000 cells run at the smallest
# build that keeps their structure. Runs go small to large, the lane last.
PNR_RUNS ?= omp_argmax_tree:1 omp_dma:0 omp_adder_tree:1 omp_seq:0 omp_job_mgr:0 \
	omp_orth:0 omp_dict_store:1 omp_ls:3 omp_lane:0
PNR_CORES ?= 3

.PHONY: pnr

# The trees take a lane count instead of the configuration struct, so their build is given
# as the lane count of that build.
PNR_LANE_UNITS := omp_adder_tree omp_argmax_tree
PNR_TOP_PARAMS = $(if $(and $(filter $(UNIT),$(PNR_LANE_UNITS)),$(filter-out 0,$(BUILD))), \
	VERILOG_TOP_PARAMS='Lanes omp_pkg::build_cfg($(BUILD)).lanes')

pnr:
ifeq ($(UNIT),)
	@status=0; for run in $(PNR_RUNS); do \
	  $(MAKE) --no-print-directory pnr UNIT=$${run%%:*} BUILD=$${run##*:} PNR_CORES=$(PNR_CORES) \
	    FLOW_ARGS="$(FLOW_ARGS)" || status=1; \
	done; exit $$status
else
	@$(MAKE) --no-print-directory synth-unit UNIT=$(UNIT) BUILD=$(BUILD) VARIANT=$(VARIANT) \
	  FLOW_ARGS="$(FLOW_ARGS) $(PNR_TOP_PARAMS)"
	@echo "== layout of $(UNIT), build $(BUILD), logs in $(WORK)/logs/asap7/$(UNIT)/$(VARIANT)"
	@$(FLOW) DESIGN_NAME=$(UNIT) NUM_CORES=$(PNR_CORES) finish > $(WORK)/pnr_$(UNIT)_$(VARIANT).log 2>&1 \
	  || { tail -n 30 $(WORK)/pnr_$(UNIT)_$(VARIANT).log; exit 1; }
	@python3 $(SYN_DIR)/pnr_check.py $(WORK) $(UNIT) $(VARIANT)
endif

clean:
	rm -rf $(WORK)
