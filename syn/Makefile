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

# Every report must hold these sections and lines, each line with a number after its label.
# The block run adds the whole block's figures.
SECTIONS := 'cells' 'setup WC' 'worst setup paths WC' 'setup start points WC' \
	'worst setup path detail WC' 'hold BC' 'worst hold paths BC' 'hold start points BC' 'reset' 'end'
GROUP_LINES := 'cells|standard cells' 'cells|standard cell area' 'cells|macros' \
	'setup|reg2reg' 'setup|in2reg' 'setup|reg2out' 'hold|reg2reg' 'hold|in2reg' 'hold|reg2out' \
	'setup start points|failing start points' 'setup start points|start points listed' \
	'hold start points|failing start points' 'hold start points|start points listed'
BLOCK_SECTIONS := 'block cells' 'block setup WC' 'block hold BC' 'block worst setup paths WC' \
	'block setup start points WC' 'block hold start points BC'
BLOCK_LINES := 'block cells|standard cells' 'block cells|standard cell area' 'block cells|macros' \
	'block cells|total area' 'block setup|reg2reg' 'block setup|in2reg' 'block setup|reg2out' \
	'block hold|reg2reg' 'block hold|in2reg' 'block hold|reg2out' \
	'block setup start points|failing start points' 'block setup start points|start points listed' \
	'block hold start points|failing start points' 'block hold start points|start points listed'

# SAT-based resource sharing did not finish on the full design in 45 minutes, so the
# flow's own synthesis script runs with SHARE off, from a copy made in the work folder.
SYNTH_SCRIPT := $(WORK)/synth_noshare.tcl

FLOW = cd $(WORK) && $(NICE) $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(SYN_DIR)/config.mk WORK_HOME=$(WORK) FLOW_VARIANT=$(VARIANT) \
	SYNTH_SCRIPT=$(SYNTH_SCRIPT) \
	$(if $(filter-out 0,$(BUILD)),VERILOG_TOP_PARAMS='Cfg omp_pkg::build_cfg($(BUILD))') $(FLOW_ARGS)

# Modules synthesized once each as their own netlist: the lane and the orthogonalizer's
# slice of residual and column registers, both instantiated once per lane. Every instance
# of one takes the build's Cfg or no parameter at all, so its own run builds the same
# netlist. synth-shell refuses a shell that breaks this.
REPEATED := omp_lane omp_orth_slice

SHELL_VARIANT := $(VARIANT)_shell
MODEL_DIR     := $(WORK)/models/$(VARIANT)
RESULTS        = $(WORK)/results/asap7/$(1)/$(2)
STA           ?= $(shell command -v sta)

.PHONY: synth synth-shell synth-block synth-linked link synth-unit ram-check check-report clean

# SYNTHESIS AND TIMING
$(SYNTH_SCRIPT): $(FLOW_HOME)/scripts/synth.tcl
	@mkdir -p $(WORK)
	@sed -e 's/^\(\s*\)synth -run :fine$$/\1synth -noshare -run :fine/' $< > $@
	@grep -q 'synth -noshare -run :fine' $@ \
	  || { rm -f $@; echo "the flow's synth.tcl changed, SHARE could not be switched off"; exit 1; }

# $(1) is the top module, $(2) the variant, $(3) the log name and $(4) the flow's target
# with any further variables. The flow runs serially even under make -j, because its rule
# for the netlist and its SDC copy would otherwise run twice at once.
define flow_step
	@echo "== $(1) $(2): $(3), log in $(WORK)/$(1)_$(2)_$(3).log"
	@$(FLOW) -j1 DESIGN_NAME=$(1) FLOW_VARIANT=$(2) $(4) > $(WORK)/$(1)_$(2)_$(3).log 2>&1 \
	  || { tail -n 30 $(WORK)/$(1)_$(2)_$(3).log; exit 1; }
endef

# Timing report of variant $(2) of $(1), with further flow variables in $(3) and further
# sections and lines in $(4) and $(5). A line is given as section and label, and the
# section's corner is left out. A missing section, or a line without a number, fails the run.
define report_run
	@rm -f $(WORK)/reports/asap7/$(1)/$(2)/omp_synth.rpt
	$(call flow_step,$(1),$(2),report,$(3) RUN_SCRIPT=$(SYN_DIR)/report.tcl RUN_LOG_NAME_STEM=omp_report run)
	@$(call report_check,$(WORK)/reports/asap7/$(1)/$(2)/omp_synth.rpt,$(SECTIONS) $(4),$(GROUP_LINES) $(5))
	@$(call start_check,$(WORK)/reports/asap7/$(1)/$(2)/omp_synth.rpt)
	@awk '/^== / { skip = 0; rows = 0; starts = / start points /; } \
	  /^== worst setup path detail/ || /^== worst hold paths/ { skip = 1 } \
	  starts && /^ *-?[0-9.]+ +[0-9]+  / && ++rows > 20 { next } !skip' \
	  $(WORK)/reports/asap7/$(1)/$(2)/omp_synth.rpt
	@echo "report: $(WORK)/reports/asap7/$(1)/$(2)/omp_synth.rpt"
endef

report_check = rpt=$(1); status=0; \
	for s in $(2); do \
	  grep -qx "== $$s" $$rpt 2>/dev/null || { echo "missing report section: $$s"; status=1; }; \
	done; \
	for g in $(3); do \
	  awk -v kind="$${g%|*}" -v label="$${g\#*|}" '/^== / { section = substr($$0, 4); \
	      sub(/ (WC|BC)$$/, "", section); next } \
	    section == kind && index($$0, label ": ") == 1 \
	      && substr($$0, length(label) + 3) ~ /^-?[0-9.]+( |$$)/ { found = 1 } \
	    END { exit !found }' $$rpt 2>/dev/null || { echo "no $${g\#*|} in report section $${g%|*}"; status=1; }; \
	done; \
	[ $$status = 0 ]

# A start point section must hold as many rows as it says it lists, as many failing rows as
# it counts failing start points, and at least one row where its slack section has a reg2reg
# path. Its worst slack and failing endpoints must match those of the reg2reg group, and its
# search must have run to the end.
start_check = awk '/^== / { section = substr($$0, 4); \
	    if (section ~ / start points (WC|BC)$$/) starts[section] = 1; next } \
	  section in starts && /^ *-?[0-9]+\.[0-9] +[0-9]+  [^ ]+ -> [^ ]+/ { \
	    rows[section]++; if ($$2 > 0) failing[section]++; next } \
	  section in starts && index($$0, "start points listed: ") == 1 { listed[section] = $$4 } \
	  section in starts && index($$0, "failing start points: ") == 1 { claimed[section] = $$4 } \
	  section in starts && index($$0, "worst slack: ") == 1 { worst[section] = ($$3 == $$6) } \
	  section in starts && index($$0, "failing endpoints: ") == 1 { ends[section] = ($$3 + 0 == $$5 + 0) } \
	  section in starts && index($$0, "search stopped") == 1 { stopped[section] = 1 } \
	  /^reg2reg: -?[0-9.]+ ps/ { paths[section] = 1 } \
	  END { for (s in starts) { base = s; sub(/ start points/, "", base); \
	    if (!(s in listed) || rows[s] + 0 != listed[s]) { \
	      printf "report section %s lists %s start points but holds %d rows\n", s, listed[s], rows[s]; bad = 1 } \
	    if (!(s in claimed) || failing[s] + 0 != claimed[s]) { \
	      printf "report section %s counts %s failing start points but holds %d failing rows\n", \
	        s, claimed[s], failing[s]; bad = 1 } \
	    if (paths[base] && rows[s] + 0 == 0) { \
	      printf "report section %s holds no start point, though %s has reg2reg paths\n", s, base; bad = 1 } \
	    if (paths[base] && !worst[s]) { \
	      printf "report section %s does not give the worst slack of %s\n", s, base; bad = 1 } \
	    if (paths[base] && !ends[s]) { \
	      printf "report section %s does not cover the failing endpoints of %s\n", s, base; bad = 1 } \
	    if (stopped[s]) { printf "report section %s stopped its search early\n", s; bad = 1 } } \
	  exit bad }' $(1)

# The same checks on a report given by hand, with BLOCK_REPORT=1 for a block report.
check-report:
	@[ -f "$(REPORT)" ] || { echo "usage: make check-report REPORT=<report> [BLOCK_REPORT=1]"; exit 1; }
	@$(call report_check,$(REPORT),$(SECTIONS) $(if $(BLOCK_REPORT),$(BLOCK_SECTIONS)),$(GROUP_LINES) \
	  $(if $(BLOCK_REPORT),$(BLOCK_LINES)))
	@$(call start_check,$(REPORT))
	@echo "$(REPORT) holds every section and line"

# Each repeated module is synthesized and timed alone, and leaves a timing model per corner.
# The rest of the block is synthesized with them as black boxes and timed whole in OpenSTA
# with their models. The flow's size threshold for keeping a module is cleared for that
# run, because it cannot cost a black box and stops, so every module keeps its hierarchy.
synth-repeated-%: $(SYNTH_SCRIPT)
	$(call flow_step,$*,$(VARIANT),synth,synth)
	@mkdir -p $(MODEL_DIR)
	$(call report_run,$*,$(VARIANT),OMP_WRITE_MODEL=1 OMP_MODEL_DIR=$(MODEL_DIR))

synth-shell: $(SYNTH_SCRIPT)
	$(call flow_step,omp_top,$(SHELL_VARIANT),synth,SYNTH_BLACKBOXES='$(REPEATED)' \
	  SYNTH_MINIMUM_KEEP_SIZE= $(call RESULTS,omp_top,$(SHELL_VARIANT))/1_2_yosys.v)
	@python3 $(SYN_DIR)/netlist.py strip --rtl $(ROOT)/rtl --build $(BUILD) \
	  $(call RESULTS,omp_top,$(SHELL_VARIANT))/1_2_yosys.v $(REPEATED)

# Name, cells, area, macros and worst reg2reg setup and hold slack with their failing
# endpoints, from a repeated module's own report, for the block run.
model_figures = $(1) $$(awk '/^== / { section = $$2 } \
	section == "cells" && /^standard cells:/ { cells = $$3 } \
	section == "cells" && /^standard cell area:/ { area = $$4 } \
	section == "cells" && /^macros:/ { macros = $$2 } \
	section == "setup" && /^reg2reg:/ { setup = $$2; setup_failing = $$4 } \
	section == "hold" && /^reg2reg:/ { hold = $$2; hold_failing = $$4 } \
	END { print cells, area, macros, setup, setup_failing + 0, hold, hold_failing + 0 }' \
	$(WORK)/reports/asap7/$(1)/$(VARIANT)/omp_synth.rpt)

define block_run
	@[ -x "$(STA)" ] || { echo "OpenSTA (sta) not found"; exit 1; }
	@for m in $(REPEATED); do \
	  grep -qx 'macros: 0' $(WORK)/reports/asap7/$$m/$(VARIANT)/omp_synth.rpt \
	    || { echo "$$m holds macros, which its timing model would hide"; exit 1; }; \
	  for c in WC BC; do [ -s $(MODEL_DIR)/$${m}_$$c.lib ] || { echo "no $$c model of $$m"; exit 1; }; done; \
	done
	$(call report_run,omp_top,$(SHELL_VARIANT),OPENROAD_EXE=$(STA) OMP_MODEL_DIR=$(MODEL_DIR) \
	  OMP_MODELS="$(foreach m,$(REPEATED),$(call model_figures,$(m)))" \
	  OMP_MODEL_REPORTS="$(foreach m,$(REPEATED),$(m) $(WORK)/reports/asap7/$(m)/$(VARIANT)/omp_synth.rpt)", \
	  $(BLOCK_SECTIONS),$(BLOCK_LINES))
endef

# Without -j the small repeated modules run first, so a fault in them shows before the shell's
# long run.
synth: $(addprefix synth-repeated-,$(REPEATED)) synth-shell
	$(block_run)

# The block run alone, on the shell, reports and models that the runs above left.
synth-block:
	$(block_run)

# LINKED NETLIST
# The shell and one netlist of each repeated module in one file, the whole top for netlist
# simulation. It is meant for BUILD=1, because the default build's netlist is too large
# to simulate.
LINKED := $(call RESULTS,omp_top,$(VARIANT)_linked)/1_2_yosys.v

define link_run
	@python3 $(SYN_DIR)/netlist.py link $(call RESULTS,omp_top,$(SHELL_VARIANT))/1_2_yosys.v \
	  $(foreach m,$(REPEATED),$(call RESULTS,$(m),$(VARIANT))/1_2_yosys.v) \
	  --out $(LINKED) --modules $(REPEATED)
endef

synth-linked: $(addprefix synth-repeated-,$(REPEATED)) synth-shell
	$(link_run)

link:
	$(link_run)

# A unit takes another build through its Cfg parameter, or its lane count through Lanes.
# slang drops an override of a parameter the top does not have without a word, so a unit
# with neither is refused for any build but the default.
LANES_PARAM = $(if $(filter-out 0,$(BUILD)),$(if $(shell grep -lE \
	'parameter\s+int\s+unsigned\s+Lanes\b' $(ROOT)/rtl/$(1).sv 2>/dev/null),\
	VERILOG_TOP_PARAMS='Lanes omp_pkg::build_cfg($(BUILD)).lanes'))

synth-unit: $(SYNTH_SCRIPT)
	@[ -n "$(UNIT)" ] || { echo "usage: make synth-unit UNIT=<module> [BUILD=<n>]"; exit 1; }
	@[ $(BUILD) = 0 ] || [ "$(UNIT)" = $(DICT_BANK_UNIT) ] \
	  || grep -qE 'parameter\s+(omp_cfg_t\s+Cfg|int\s+unsigned\s+Lanes)\b' \
	  $(ROOT)/rtl/$(UNIT).sv || { echo "$(UNIT) has no Cfg or Lanes parameter, so only build 0"; exit 1; }
	$(call flow_step,$(UNIT),$(VARIANT),synth,$(call LANES_PARAM,$(UNIT)) synth)
	$(call report_run,$(UNIT),$(VARIANT))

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
# The block is laid out unit by unit. A unit past about 40,000 cells runs at the smallest
# build that keeps its structure, LANES=32 for the adder tree, the orthogonalizer and the
# dictionary store and K_MAX=8 for the LS unit. The LS unit is laid out without its binary32
# units (49,347 cells at the default build and 28,243 at K_MAX=8), and the store without its
# banks and load writer, and those pieces are laid out on their own.
# The argmax tree has 32,801 cells at the default build, so it stays there.
PNR_RUNS ?= omp_dma:0 omp_lane:0 omp_adder_tree:1 omp_seq:0 omp_job_mgr:0 omp_argmax_tree:0 \
	$(PNR_LS_RUNS) omp_orth:1 $(PNR_STORE_RUNS)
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

# ORTHOGONALIZER WITH SLICE MACROS
# The orthogonalizer is laid out with its slices as hard macros of the same build, placed as
# units/omp_orth.mk says. The slice's layout and its abstract (LEF, and a Liberty model per
# corner) are made first when missing. ORTH_SLICE_STAGE=3_place takes the abstract from the
# slice's placement instead, for floorplan trials without routing the slice.
ORTH_SLICE_STAGE ?= 6_final
ORTH_SLICE_DIR    = $(call RESULTS,omp_orth_slice,$(VARIANT))
ORTH_SLICE_LEF    = $(ORTH_SLICE_DIR)/omp_orth_slice.lef
ORTH_NETLIST      = $(call RESULTS,omp_orth,$(VARIANT))/1_2_yosys.v

.PHONY: orth-slice-abstract orth-netlist

ifeq ($(UNIT),omp_orth)
pnr: orth-slice-abstract
synth-unit: orth-netlist
endif

orth-slice-abstract: $(ORTH_SLICE_LEF)

$(ORTH_SLICE_DIR)/6_final.odb:
	@$(MAKE) --no-print-directory pnr UNIT=omp_orth_slice BUILD=$(BUILD) VARIANT=$(VARIANT) \
	  PNR_CORES=$(PNR_CORES) FLOW_ARGS="$(FLOW_ARGS)"

$(ORTH_SLICE_DIR)/3_place.odb:
	@$(MAKE) --no-print-directory synth-unit UNIT=omp_orth_slice BUILD=$(BUILD) VARIANT=$(VARIANT) \
	  FLOW_ARGS="$(FLOW_ARGS)"
	$(call flow_step,omp_orth_slice,$(VARIANT),place,NUM_CORES=$(PNR_CORES) place)

# A slice that failed its own check is never used, even when its result is left from an
# earlier run.
$(ORTH_SLICE_LEF): $(ORTH_SLICE_DIR)/$(ORTH_SLICE_STAGE).odb
	$(if $(filter 6_final,$(ORTH_SLICE_STAGE)), \
	  @python3 $(SYN_DIR)/pnr_check.py $(WORK) omp_orth_slice $(VARIANT))
	$(call flow_step,omp_orth_slice,$(VARIANT),abstract,NUM_CORES=$(PNR_CORES) \
	  ABSTRACT_SOURCE=$(ORTH_SLICE_STAGE) do-generate_abstract)

# The front end leaves the build's Cfg on each slice instance, which OpenROAD's Verilog
# reader refuses, so it is checked and stripped as in synth-shell.
orth-netlist: $(ORTH_SLICE_LEF) $(SYNTH_SCRIPT)
	$(call flow_step,omp_orth,$(VARIANT),netlist,$(ORTH_NETLIST))
	@python3 $(SYN_DIR)/netlist.py strip --rtl $(ROOT)/rtl --build $(BUILD) $(ORTH_NETLIST) omp_orth_slice

# LS UNIT LAYOUT
# The whole LS unit at K_MAX=8 would need about 18 GB to lay out, so its binary32 units are
# laid out on their own, and omp_ls without them. The units' netlists do not depend on the
# build. The layout of omp_ls runs under a variant ending in _split, for which
# units/omp_ls.mk makes the units black boxes and picks the synthesis script below. The
# script flattens the netlist and turns every black box pin but the clock and reset into a
# port named <instance>__<pin>, which constraint.sdc times against the unit's own delays.
# Under any other variant, synth-unit still gives the whole LS unit.
PNR_LS_RUNS    := omp_fp32_from_int:0 omp_fp32_fma:0 omp_fp32_rsqrt:0 omp_ls:3
LS_SPLIT_SYNTH := $(WORK)/synth_ls_split.tcl
LS_SPLIT_STEP  := set boxes [lmap m $$::env(SYNTH_BLACKBOXES) {string cat t: $$m}]; \
	foreach box $$boxes { select -assert-min 1 $$box }; \
	setattr -mod -unset keep_hierarchy; scratchpad -set flatten.separator __; flatten; \
	expose -evert -sep __ {*}$$boxes; select -assert-none {*}$$boxes; \
	delete -port w:*__clk_i w:*__rst_ni; opt_clean -purge

ifeq ($(UNIT),omp_ls)
  ifneq ($(filter pnr,$(MAKECMDGOALS)),)
    VARIANT := build$(BUILD)_split
  endif
endif

ifneq ($(filter %_split,$(VARIANT)),)
synth-unit: $(LS_SPLIT_SYNTH)
endif

# The step goes in after the last clean-up and ahead of the tie cells, buffers and checks.
$(LS_SPLIT_SYNTH): $(SYNTH_SCRIPT)
	@sed -e '/^# Technology mapping of constant hi/i $(LS_SPLIT_STEP)' $< > $@
	@grep -q '^set boxes ' $@ \
	  || { rm -f $@; echo "the flow's synth.tcl changed, the LS split step could not go in"; exit 1; }

# DICTIONARY STORE LAYOUT
# The whole store at LANES=32 (65,354 cells at synthesis, 128 bank macros on a 925 x 737 um
# die) would need more than 20 GB and four hours to route, so its banks and its load writer
# are laid out on their own, and the rest of the store without them. That layout runs
# under a variant ending in _split, for which units/omp_dict_store.mk makes the two black
# boxes and the LS unit's split step turns their pins into ports.
# VARIANT=build<n> on the command line still lays out the whole store.
PNR_STORE_RUNS := omp_ram_sp:1 omp_dict_loader:1 omp_dict_store:1

ifeq ($(UNIT),omp_dict_store)
  ifneq ($(filter pnr,$(MAKECMDGOALS)),)
    VARIANT := build$(BUILD)_split
  endif
endif

# A bank is the RAM wrapper at the store's bank depth for the build, under a variant of its own.
DICT_BANK_UNIT := omp_ram_sp

ifeq ($(UNIT),$(DICT_BANK_UNIT))
  VARIANT := build$(BUILD)_dict_bank
  override FLOW_ARGS += VERILOG_TOP_PARAMS='Depth 2*omp_pkg::build_cfg($(BUILD)).slot_words'
endif

clean:
	rm -rf $(WORK)
