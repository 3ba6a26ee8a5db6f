SHELL := /bin/bash

BUILDS := 0 1 2 3 4 5
DEFAULT_BUILD := 0
FULL_TESTS := smoke random back_to_back ring_wrap backpressure desc_checks registers load_crc axi_errors \
	reset cycle_target zero_pilots tied_atoms duplicate_column shapes pivot_limit
FULL_TESTS += ecc_dict ecc_qstore ecc_pilot ecc_rstore ecc_loadbuf ecc_last
FULL_TESTS += registers_b2b reset_b2b doorbell doorbell_b2b support corner_stops k_limits
FULL_TESTS += fill_beside_jobs load_refused scrub_extent scrub_rows
FULL_TESTS += axi_error_matrix pilot_error_prefetched abort_running abort_prefetched abort_prefetched_pilots abort_backsub watchdog_expiry watchdog_b2b watchdog_slow_predecessor completion_write_error result_backpressure reset_traffic
FULL_TESTS += load_slot_in_use load_check_race load_failures abort_during_load load_bad_shape scrub capacity random_init
FULL_TESTS += pilot_address_checks abort_sweep
FULL_TESTS += full_ring lone_write_errors watchdog_prefetched slot_events
FULL_TESTS += refused_load_race burst_pilot_errors burst_load_errors burst_write_errors
FULL_TESTS += later_faults counter_saturation load_while_scrubbing
FULL_TESTS += load_abort_drain load_status_after_start
FULL_TESTS += scrub_multi_fatal watchdog_b2b_target
FULL_TESTS += broadcast_row
SHORT_TESTS := smoke random
LANES32_TESTS := capacity
LANES32_TESTS += fuzz-seed4
LANES32_TESTS += load_refusal_timing slot_registers_not_valid
LANES32_TESTS += qshift_reach
LANES32_TESTS += broadcast_row
LANES32_TESTS += kill_across_handoff reset_across_handoff
LANES32_TESTS += kill_in_pivot
# A run named <test>-seed<N> repeats a test of its build on seed N.
SEED_RUNS := random-seed2
# The random fault test runs on two fixed seeds.
SEED_RUNS += fuzz-seed1 fuzz-seed2
SEED ?= 1
JOBS ?= 8
RUN_TIMEOUT ?= 1200
# The default build runs the long tests, so it gets the optimizer and most compile jobs. The
# 64-atom build gets the optimizer too, because its long result writes ran five times slower
# without it, and so does the 32-lane build, whose rule tests and sweeps ran about six times
# slower without it. The other builds run short tests, where a cheap compile wins.
TB_OPT ?= -O1
TB_OPT_SHORT ?= -O0
OPT_BUILDS := $(DEFAULT_BUILD) 1 4
SHORT_COMPILE_JOBS ?= 2

RTL_F ?= rtl/omp.f
RTL_SRCS := $(shell sed -e 's@//.*@@' $(RTL_F))
TB_SRCS := dv/model/omp_model_dpi_pkg.sv dv/tb/omp_tb_pkg.sv dv/tb/omp_apb_bfm.sv \
	dv/tb/omp_axi_mem.sv dv/tb/omp_tb_top.sv
TB_INCS := $(wildcard dv/tb/*.svh)
# Cover points are compiled into the default build only, beside the coverage instrumentation.
COV_TB_SRCS := $(wildcard dv/tb/omp_tb_cover*.sv)
MODEL_SRCS := dv/model/omp_model.cpp dv/model/omp_model_dpi.cpp
MODEL_HDRS := $(wildcard dv/model/*.h)
KNOWN_FAILURES := dv/known_failures.txt

TB_DIR := build/tb
LINT_DIR := build/lint
ELAB_DIR := build/elab
# RAM macros are black boxes to elaboration
MACRO_MODELS := $(wildcard syn/models/fake*.v)

VERILATOR_TB := verilator --binary --timing --assert -O2 --x-assign unique --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style \
	--top-module omp_tb_top -Idv/tb -LDFLAGS -lz

TB_BINS := $(foreach b,$(BUILDS),$(TB_DIR)/build$(b)/Vomp_tb_top)

# RULE TESTS AND PROBES
# Directed tests of the rules a host relies on, written from the interface note alone:
# registers, loads, the error log, the interrupt and the scrubber (HOST_RULE_TESTS), and jobs,
# rings, DMA and AXI (JOB_RULE_TESTS). Beside them on the 32-lane build run the resets and
# aborts inside a renormalization sweep, the lane-square and renormalization cases, and the
# probes of the known issues. The long result writes run on the 64-atom build, because only
# its results reach the 64-beat burst split.
HOST_RULE_TESTS := reg_decode reg_pointers errlog_full errlog_lost_saturation irq_timing \
	irq_w1c_race load_end_races load_shadow scrub_rate ecc_count_coincide errlog_mixed \
	load_high_source load_busy_slot_fail reset_registers errlog_pop_race irq_w1c_sources \
	axi_error_count
JOB_RULE_TESTS := dead_entries watchdog_result_write completion_b_held write_pileup consumed_limit \
	desc_widths abort_early enable_toggle doorbell_repeat irq_host kill_races completion_irq_timing \
	abort_dead watchdog_limit_change ring_limits head_timing write_fault_pairs end_races \
	high_addresses reset_states descriptor_kills transfer_sizes doorbell_sweep tail_behind_read
SWEEP_TESTS := reset_in_sweep abort_in_sweep
LANE_TESTS := kill_at_finish lane_square wide_column renorm_edges
# Each probe runs on the one of seeds 1 to 3 that kept its case in the fewest cycles.
PROBE_TESTS := load_stream_trickle-seed2 slow_completion_watchdog-seed2 scrub_count_beside_jobs-seed2 \
	full_scale_search-seed2
K64_TESTS := result_write_splits-seed3

ALL_RUNS := $(foreach t,$(FULL_TESTS) $(SEED_RUNS),run-$(DEFAULT_BUILD)-$(t)) \
	$(foreach b,$(filter-out $(DEFAULT_BUILD),$(BUILDS)),$(foreach t,$(SHORT_TESTS),run-$(b)-$(t))) \
	$(foreach t,$(LANES32_TESTS),run-1-$(t)) \
	$(foreach t,$(HOST_RULE_TESTS) $(JOB_RULE_TESTS) $(SWEEP_TESTS) $(LANE_TESTS) $(PROBE_TESTS),run-1-$(t)) \
	$(foreach t,$(K64_TESTS),run-4-$(t))
# RUN ORDER
# make -j starts runs in list order, so the longest go first and the last job does not
# start late. The order follows the wall times that each run leaves in <test>.time, with the
# default build's runs at one and a half times their time on a plain build, for coverage.
# Runs not named here follow in their own order.
LONG_RUNS := run-0-cycle_target run-0-watchdog_b2b_target run-1-kill_in_pivot \
	run-4-result_write_splits-seed3 run-0-load_abort_drain run-1-load_stream_trickle-seed2 \
	run-0-shapes run-5-random run-0-watchdog_b2b run-1-end_races run-2-random run-0-fill_beside_jobs \
	run-1-slow_completion_watchdog-seed2 run-1-fuzz-seed4 run-3-random run-1-capacity run-0-ring_wrap \
	run-0-fuzz-seed1 run-0-doorbell run-0-fuzz-seed2 run-0-back_to_back run-1-renorm_edges \
	run-0-support run-1-dead_entries run-1-errlog_lost_saturation run-0-axi_error_matrix \
	run-0-abort_during_load run-0-random run-1-lane_square run-0-scrub_extent run-0-random-seed2
TEST_RUNS := $(foreach r,$(LONG_RUNS),$(filter $(r),$(ALL_RUNS))) $(filter-out $(LONG_RUNS),$(ALL_RUNS))
UNIT_DIRS := $(patsubst %/Makefile,%,$(wildcard dv/unit/*/Makefile))

.PHONY: all lint test elab study model-test synth pnr mutants mutants-ci mutants-eqy tb-bins test-runs test-summary unit-tests clean
.PHONY: load-beside-jobs fuzz-seeds fuzz-seeds-summary
.PHONY: $(TEST_RUNS)

all: lint test elab

# LINT
LINT_RUNS := $(foreach b,$(BUILDS),lint-$(b))
# Every slang warning fails the build. Waivers go in dv/lint/slang.f, which is read after these.
SLANG_WARNINGS := -Wextra -Werror
.PHONY: $(LINT_RUNS)

lint:
	@$(MAKE) --no-print-directory -j$(JOBS) -k $(LINT_RUNS)

$(LINT_RUNS): lint-%:
	@mkdir -p $(LINT_DIR)
	@status=0; \
	verilator --lint-only -Wall --top-module omp_lint_top -GBUILD=$* dv/lint/waivers.vlt \
	  -f $(RTL_F) dv/lint/omp_lint_top.sv > $(LINT_DIR)/verilator_b$*.log 2>&1 \
	  || { cat $(LINT_DIR)/verilator_b$*.log; status=1; }; \
	slang $(SLANG_WARNINGS) -f dv/lint/slang.f -f $(RTL_F) dv/lint/omp_lint_top.sv --top omp_lint_top \
	  -G BUILD=$* > $(LINT_DIR)/slang_b$*.log 2>&1 \
	  || { cat $(LINT_DIR)/slang_b$*.log; status=1; }; \
	if [ $$status = 0 ]; then echo "lint build $*: clean"; else echo "lint build $*: FAILED"; fi; \
	exit $$status

# TEST
# The default build is compiled with line, branch and user coverage and the cover points, and
# every run writes its own data file beside its log, so make coverage reuses the runs of
# make test. COV_FLAGS= gives a plain default build. A change of flags alone does not rebuild
# a testbench, so a plain build goes in a TB_DIR of its own.
COV_ON_FLAGS := --coverage-line --coverage-user
COV_FLAGS ?= $(COV_ON_FLAGS)
COV_CPP := dv/coverage/omp_cov_exit.cpp
COV_VLT := dv/coverage/tb_off.vlt
cov_on = $(and $(filter $(1),$(DEFAULT_BUILD)),$(strip $(COV_FLAGS)))
cov_args = $(if $(call cov_on,$(1)),$(COV_FLAGS) $(COV_VLT))
cov_srcs = $(if $(call cov_on,$(1)),$(COV_TB_SRCS) $(abspath $(COV_CPP)))

# Each run waits only for its own testbench, so runs of the small builds fill the cores while
# the default build compiles. Results of an earlier make test are removed first, so a run
# whose testbench fails to compile has no exit code and fails the summary.
test:
	@rm -f $(foreach b,$(BUILDS),$(TB_DIR)/build$(b)/*.rc) $(TB_DIR)/unit_*.rc
	@$(MAKE) --no-print-directory -j$(JOBS) -k test-runs unit-tests; \
	  $(MAKE) --no-print-directory test-summary

# The run-once code of an optimized build is compiled without the optimizer. With coverage on
# the default build's holds one function of about 40,000 coverage inserts, and gcc -O1 had not
# finished it after 50 minutes. -CFLAGS would reach that code too, so the levels go in through
# Verilator's makefile.
TB_OPT_DEFAULT = -MAKEFLAGS "OPT_FAST=$(TB_OPT) OPT_SLOW=-O0"

tb-bins: $(TB_BINS)

$(TB_DIR)/build%/Vomp_tb_top: $(RTL_SRCS) $(RTL_F) $(TB_SRCS) $(TB_INCS) $(COV_TB_SRCS) $(COV_CPP) $(COV_VLT) $(MODEL_SRCS) $(MODEL_HDRS)
	@mkdir -p $(@D)
	@echo "== compile testbench, build $*"
	@$(VERILATOR_TB) -GBUILD=$* -Mdir $(@D) \
	  $(if $(filter $*,$(DEFAULT_BUILD)),--build-jobs $(JOBS),--build-jobs $(SHORT_COMPILE_JOBS)) \
	  $(if $(filter $*,$(OPT_BUILDS)),$(TB_OPT_DEFAULT),-CFLAGS "$(TB_OPT_SHORT)") \
	  -CFLAGS "-I$(CURDIR)/dv/model" $(call cov_args,$*) -f $(RTL_F) $(TB_SRCS) $(call cov_srcs,$*) \
	  $(abspath $(MODEL_SRCS)) > $(@D)/compile.log 2>&1 \
	  || { tail -n 40 $(@D)/compile.log; exit 1; }

test-runs: $(TEST_RUNS)

$(foreach b,$(BUILDS),$(eval $(filter run-$(b)-%,$(TEST_RUNS)): $(TB_DIR)/build$(b)/Vomp_tb_top))

# Each run leaves a log, an exit code and its wall time in seconds, and never stops the others.
$(TEST_RUNS): run-%:
	@b=$(word 1,$(subst -, ,$*)); t=$(subst $(word 1,$(subst -, ,$*))-,,$*); \
	  dir=$(TB_DIR)/build$$b; test=$${t%-seed*}; seed=$(SEED); \
	  [ "$$test" != "$$t" ] && seed=$${t##*-seed}; \
	  rm -f $$dir/$$t.dat $$dir/$$t.time; start=$$(date +%s); \
	  timeout $(RUN_TIMEOUT) $$dir/Vomp_tb_top +TEST=$$test +SEED=$$seed \
	    +verilator+seed+$$seed +verilator+rand+reset+2 +verilator+coverage+file+$$dir/$$t.dat \
	    > $$dir/$$t.log 2>&1; \
	  echo $$? > $$dir/$$t.rc; \
	  echo $$(( $$(date +%s) - start )) > $$dir/$$t.time; \
	  echo "   ran build $$b $$t in $$(cat $$dir/$$t.time) s: $$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$dir/$$t.log | tail -n 1)"

# RULE TEST SHORTCUTS
# make host-rules and make job-rules run their lists one after another through the runs of
# make test and print PASS, KNOWN or FAIL for each. Every run has the job rules' AXI port
# monitor, and make job-rules-monitored runs the tests of JOB_MONITORED on the 32-lane build.
JOB_MONITORED := random backpressure axi_error_matrix fuzz
.PHONY: host-rules job-rules job-rules-monitored

define rule_summary
	@status=0; for t in $(1); do \
	  $(MAKE) --no-print-directory run-1-$$t; log=$(TB_DIR)/build1/$$t.log; \
	  rc=$$(cat $(TB_DIR)/build1/$$t.rc 2>/dev/null || echo 1); \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$log 2>/dev/null | tail -n 1); \
	  if [ "$$rc" = 0 ] && [[ "$$line" =~ ' 0 failed' ]]; then echo "PASS  $$t"; \
	  elif grep -q "^1:$$t " $(KNOWN_FAILURES); then echo "KNOWN $$t"; \
	  else echo "FAIL  $$t"; status=1; fi; \
	done; exit $$status
endef

host-rules:
	$(call rule_summary,$(HOST_RULE_TESTS))

job-rules:
	$(call rule_summary,$(JOB_RULE_TESTS))

# Unit testbenches compile beside the top-level ones.
UNIT_BINS := $(addprefix unit-bin-,$(notdir $(UNIT_DIRS)))
.PHONY: unit-bins $(UNIT_BINS)

unit-bins: $(UNIT_BINS)

$(UNIT_BINS): unit-bin-%:
	@mkdir -p $(TB_DIR)
	@$(MAKE) --no-print-directory -C dv/unit/$* build > $(TB_DIR)/unit_$*_build.log 2>&1 \
	  || { tail -n 40 $(TB_DIR)/unit_$*_build.log; exit 1; }

# Each unit testbench runs as soon as its own builds are done, beside the top-level runs.
UNIT_RUNS := $(addprefix unit-run-,$(notdir $(UNIT_DIRS)))
.PHONY: $(UNIT_RUNS)

unit-tests: $(UNIT_RUNS)

$(UNIT_RUNS): unit-run-%: unit-bin-%
	@d=dv/unit/$*; target=""; \
	  grep -q '^run:' $$d/Makefile && target=run; \
	  [ -z "$$target" ] && grep -q '^test:' $$d/Makefile && target=test; \
	  [ -n "$$target" ] || exit 0; \
	  start=$$(date +%s); \
	  $(MAKE) --no-print-directory -C $$d $$target > $(TB_DIR)/unit_$*.log 2>&1; \
	  echo $$? > $(TB_DIR)/unit_$*.rc; \
	  echo $$(( $$(date +%s) - start )) > $(TB_DIR)/unit_$*.time; \
	  echo "   ran unit $* in $$(cat $(TB_DIR)/unit_$*.time) s: exit $$(cat $(TB_DIR)/unit_$*.rc)"

# A run passes when it exits with zero and its last line reports no failed check.
test-summary:
	@status=0; printf '\n%-8s %-24s %-8s %6s  %s\n' build test result time checks; \
	for r in $(TEST_RUNS); do \
	  b=$$(echo $$r | cut -d- -f2); t=$$(echo $$r | cut -d- -f3-); \
	  log=$(TB_DIR)/build$$b/$$t.log; rc=$$(cat $(TB_DIR)/build$$b/$$t.rc 2>/dev/null || echo 1); \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$log 2>/dev/null | tail -n 1); \
	  if [ "$$rc" = 0 ] && [[ "$$line" =~ ' 0 failed' ]]; then result=PASS; \
	  elif grep -q "^$$b:$$t " $(KNOWN_FAILURES) 2>/dev/null; then result=KNOWN; \
	  else result=FAIL; status=1; fi; \
	  time=$$(cat $(TB_DIR)/build$$b/$$t.time 2>/dev/null || echo -); \
	  printf '%-8s %-24s %-8s %5s s  %s\n' $$b $$t $$result $$time "$${line:-no summary line, exit $$rc}"; \
	done; \
	for d in $(UNIT_DIRS); do \
	  name=$$(basename $$d); rc=$$(cat $(TB_DIR)/unit_$$name.rc 2>/dev/null || echo none); \
	  time=$$(cat $(TB_DIR)/unit_$$name.time 2>/dev/null || echo -); \
	  if [ "$$rc" = 0 ]; then result=PASS; \
	  elif grep -q "^unit:$$name " $(KNOWN_FAILURES) 2>/dev/null; then result=KNOWN; \
	  else result=FAIL; status=1; fi; \
	  printf '%-8s %-24s %-8s %5s s  %s\n' unit $$name $$result $$time "exit $$rc"; \
	done; exit $$status

# COVERAGE
# Line and branch figures of the RTL and the cover points of dv/tb/omp_tb_cover.sv, merged
# from the data files that the default build's runs of make test leave beside their logs. A
# run that is missing or older than the testbench runs first, so the target also works alone.
# A line is a source line of a block that Verilator instruments. A branch is one arm of a
# decision: each side of an if (an absent else too), of an else-if chain and of a ?:, and
# each case item. Verilator files else-if and case arms among its line points, so report.py
# counts those points as branches as well as lines. Verilator places no point in package
# functions or in omp_top, which holds only instances and wires, and omp_ram_macro is read
# by synthesis only, so the report lists these files as not measured. Verilator 5.052 never
# counts an arm of an if inside a function that ends in a return (seen on a small case), so
# such arms, mostly saturation in rounding functions, stay in the figures as missed.
COV_DIR := $(TB_DIR)/coverage
COV_EXCLUSIONS := dv/coverage/exclusions.txt
COV_RCS := $(foreach t,$(FULL_TESTS) $(SEED_RUNS),$(TB_DIR)/build$(DEFAULT_BUILD)/$(t).rc)
COV_DATS := $(COV_RCS:.rc=.dat)

.PHONY: coverage coverage-report

coverage:
	@$(MAKE) --no-print-directory -s -j$(JOBS) -k $(COV_RCS); \
	  $(MAKE) --no-print-directory coverage-report

$(COV_RCS): $(TB_DIR)/build$(DEFAULT_BUILD)/%.rc: $(TB_DIR)/build$(DEFAULT_BUILD)/Vomp_tb_top
	@$(MAKE) --no-print-directory run-$(DEFAULT_BUILD)-$*

coverage-report:
	@mkdir -p $(COV_DIR)
	@status=0; for f in $(COV_DATS); do \
	  [ -s $$f ] || { echo "FAIL: no coverage data $$f"; status=1; }; \
	done; [ $$status = 0 ] || { echo "coverage: FAILED (is COV_FLAGS empty?)"; exit 1; }
	@verilator_coverage -write $(COV_DIR)/merged.dat $(COV_DATS) > $(COV_DIR)/merge.log 2>&1 \
	  || { cat $(COV_DIR)/merge.log; echo "coverage: FAILED"; exit 1; }
	@verilator_coverage --annotate $(COV_DIR)/annotated --annotate-min 1 $(COV_DIR)/merged.dat \
	  > $(COV_DIR)/annotate.log 2>&1 || { cat $(COV_DIR)/annotate.log; echo "coverage: FAILED"; exit 1; }
	@python3 dv/coverage/report.py $(COV_DIR)/merged.dat --exclusions $(COV_EXCLUSIONS) \
	  --missed $(COV_DIR)/missed.txt --rtl $(filter %.sv,$(RTL_SRCS))

# ELABORATION
# Yosys must find no latch, loop, undriven or multiply driven net in any build. The default
# build reads omp_top itself; the others go through the lint top, which picks the build.
# read_slang flattens the design and lowers every process itself, so instead of a second proc
# (and its opt_expr) the run asserts that no process is left. Each run holds about 6 GB,
# so at most ELAB_JOBS run at once.
ELAB_JOBS ?= 2
ELAB_RUNS := $(foreach b,$(BUILDS),elab-$(b))
.PHONY: $(ELAB_RUNS)

elab_top = $(if $(filter $(1),$(DEFAULT_BUILD)),--top omp_top,-G BUILD=$(1) --top omp_lint_top dv/lint/omp_lint_top.sv)
elab_script = read_verilog -lib $(MACRO_MODELS); \
	read_slang -D SYNTHESIS -f $(RTL_F) $(call elab_top,$(1)); \
	hierarchy -top $(if $(filter $(1),$(DEFAULT_BUILD)),omp_top,omp_lint_top); select -assert-none p:*; \
	check -assert; \
	tee -o $(ELAB_DIR)/latches_b$(1).txt select -count t:$$dlatch t:$$adlatch t:$$dlatchsr t:$$_DLATCH*; \
	select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr t:$$_DLATCH*

elab:
	@$(MAKE) --no-print-directory -j$(ELAB_JOBS) -k $(ELAB_RUNS)

$(ELAB_RUNS): elab-%:
	@mkdir -p $(ELAB_DIR)
	@TMPDIR=/tmp yosys -q -l $(ELAB_DIR)/yosys_b$*.log -p '$(call elab_script,$*)' \
	  || { grep -E "ERROR|Warning" $(ELAB_DIR)/yosys_b$*.log | tail -n 40; echo "elab build $*: FAILED"; exit 1; }
	@echo "elab build $*: check passed, latches: $$(cat $(ELAB_DIR)/latches_b$*.txt)"

job-rules-monitored: $(TB_DIR)/build1/Vomp_tb_top
	@status=0; for t in $(JOB_MONITORED); do \
	  log=$(TB_DIR)/build1/monitored-$$t.log; \
	  timeout $(RUN_TIMEOUT) $(TB_DIR)/build1/Vomp_tb_top +TEST=monitored +INNER=$$t +SEED=$(SEED) \
	    +verilator+seed+$(SEED) +verilator+rand+reset+2 > $$log 2>&1 || status=1; \
	  echo "   monitored $$t: $$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$log | tail -n 1)"; \
	done; exit $$status

# LOAD BESIDE JOBS (outside CI for its run time)
load-beside-jobs: $(TB_DIR)/build$(DEFAULT_BUILD)/Vomp_tb_top
	@dir=$(TB_DIR)/build$(DEFAULT_BUILD); \
	  timeout $(RUN_TIMEOUT) $$dir/Vomp_tb_top +TEST=load_beside_jobs +SEED=$(SEED) \
	    +verilator+seed+$(SEED) +verilator+rand+reset+2 > $$dir/load_beside_jobs.log 2>&1; \
	  rc=$$?; grep -E '^load beside jobs|^[0-9]+ passed, [0-9]+ failed$$' $$dir/load_beside_jobs.log; \
	  exit $$rc

# RANDOM SEEDS (outside CI for its run time)
# The random fault test and the random test of FUZZ_BUILDS run on FUZZ_SEEDS seeds from
# FUZZ_FIRST_SEED, up to JOBS at a time, seed by seed so that a stopped run has covered
# every build alike. The testbenches are plain builds of their own under FUZZ_DIR, compiled
# one after another with the optimizer on every build, because an unoptimized 128-lane build
# ran past RUN_TIMEOUT. A run that times out or leaves no summary line is a failure.
FUZZ_DIR := build/tb_fuzz
FUZZ_OPT ?= -O1
FUZZ_SEEDS ?= 32
FUZZ_FIRST_SEED ?= 1
FUZZ_BUILDS ?= $(BUILDS)
FUZZ_TESTS := fuzz random
FUZZ_SEED_LIST = $(shell seq $(FUZZ_FIRST_SEED) $$(( $(FUZZ_FIRST_SEED) + $(FUZZ_SEEDS) - 1 )))
FUZZ_BINS := $(foreach b,$(FUZZ_BUILDS),$(FUZZ_DIR)/build$(b)/Vomp_tb_top)

$(FUZZ_DIR)/build%/Vomp_tb_top: $(RTL_SRCS) $(RTL_F) $(TB_SRCS) $(TB_INCS) $(MODEL_SRCS) $(MODEL_HDRS)
	@mkdir -p $(@D)
	@echo "== compile plain testbench, build $*"
	@$(VERILATOR_TB) -GBUILD=$* -Mdir $(@D) --build-jobs $(JOBS) \
	  -MAKEFLAGS "OPT_FAST=$(FUZZ_OPT) OPT_SLOW=-O0" -CFLAGS "-I$(CURDIR)/dv/model" \
	  -f $(RTL_F) $(TB_SRCS) $(abspath $(MODEL_SRCS)) > $(@D)/compile.log 2>&1 \
	  || { tail -n 40 $(@D)/compile.log; exit 1; }

# Results of the listed builds and seeds are removed first, so the summary never counts a
# run of an older design.
fuzz-seeds: $(FUZZ_BINS)
	@for s in $(FUZZ_SEED_LIST); do for b in $(FUZZ_BUILDS); do for t in $(FUZZ_TESTS); do \
	  rm -f $(FUZZ_DIR)/build$$b/seeds/$$t-$$s.*; echo "$$b $$t $$s"; done; done; done | \
	  xargs -P $(JOBS) -L 1 sh -c 'dir=$(FUZZ_DIR)/build$$0/seeds; mkdir -p $$dir; start=$$(date +%s); \
	    timeout $(RUN_TIMEOUT) $(FUZZ_DIR)/build$$0/Vomp_tb_top +TEST=$$1 +SEED=$$2 \
	      +verilator+seed+$$2 +verilator+rand+reset+2 > $$dir/$$1-$$2.log 2>&1; \
	    echo $$? > $$dir/$$1-$$2.rc; echo $$(( $$(date +%s) - start )) > $$dir/$$1-$$2.time'
	@$(MAKE) --no-print-directory fuzz-seeds-summary

# Exit code 124 is the time-out of coreutils timeout.
fuzz-seeds-summary:
	@status=0; for b in $(FUZZ_BUILDS); do \
	  seeds=""; checked=0; failed=0; longest=0; list=""; dir=$(FUZZ_DIR)/build$$b/seeds; \
	  for t in $(FUZZ_TESTS); do runs=0; for s in $(FUZZ_SEED_LIST); do \
	    [ -f $$dir/$$t-$$s.rc ] || continue; \
	    runs=$$((runs + 1)); rc=$$(cat $$dir/$$t-$$s.rc); log=$$dir/$$t-$$s.log; \
	    time=$$(cat $$dir/$$t-$$s.time 2>/dev/null || echo 0); [ $$time -gt $$longest ] && longest=$$time; \
	    done_jobs=$$(sed -n 's/^jobs: [0-9]* submitted, \([0-9]*\) completed.*/\1/p' $$log | tail -n 1); \
	    checked=$$((checked + $${done_jobs:-0})); \
	    line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$log | tail -n 1); \
	    if [ "$$rc" = 124 ]; then failed=$$((failed + 1)); list="$$list $$t:$$s(timed out)"; \
	    elif [ "$$rc" != 0 ] || ! [[ "$$line" =~ ' 0 failed' ]]; then \
	      failed=$$((failed + 1)); list="$$list $$t:$$s"; fi; \
	  done; seeds="$$seeds $$t $$runs,"; done; \
	  echo "build $$b: seeds run:$${seeds%,}; $$checked jobs checked; longest run $$longest s;" \
	    "$$failed failed$${list:+ ($${list# })}"; \
	  [ $$failed = 0 ] || status=1; \
	done; exit $$status

# KILLS DURING A PIVOT TEST, FULL SWEEPS (outside CI for its run time)
# kill_in_pivot sweeps its part behind a long back substitution one cycle at a time over the
# whole of the victim's run, on the optimized plain testbench of the 32-lane build. A round
# there costs a 32-atom job, so the run takes about 40 minutes.
.PHONY: kill-in-pivot-full

kill-in-pivot-full: $(FUZZ_DIR)/build1/Vomp_tb_top
	@log=$(FUZZ_DIR)/build1/kill_in_pivot_full.log; start=$$(date +%s); \
	  $(FUZZ_DIR)/build1/Vomp_tb_top +TEST=kill_in_pivot +PIVOT_FULL +SEED=$(SEED) \
	    +verilator+seed+$(SEED) +verilator+rand+reset+2 > $$log 2>&1; rc=$$?; \
	  grep -E '^part [12], (abort|limit) sweep|^[0-9]+ passed, [0-9]+ failed$$' $$log; \
	  echo "kill-in-pivot-full: exit $$rc after $$(( $$(date +%s) - start )) s, log $$log"; \
	  exit $$rc

# NUMERICS STUDY, SYNTHESIS AND MUTANTS (outside CI)
study:
	python3 dv/scripts/omp_study.py

# The C++ model against binary32 from SoftFloat, the NumPy OMP and the committed case files
model-test:
	python3 dv/model/test_model.py

synth:
	$(MAKE) -C syn synth

# Every unit laid out alone, at the build that syn/Makefile gives it
pnr:
	$(MAKE) -C syn pnr

# The full support set runs as one shard per dictionary file, side by side, and its
# figure is the sum over the shards.
TARGET_BIN := $(TB_DIR)/build$(DEFAULT_BUILD)/Vomp_tb_top
TARGET_PLUSARGS := +SEED=$(SEED) +verilator+seed+$(SEED) +verilator+rand+reset+2 +TIMEOUT=2000000000
SUPPORT_SHARDS := 0 1 2 3
SUPPORT_SHARD_JOBS := 500

.PHONY: support crossing
support: $(TARGET_BIN)
	@dir=$(TB_DIR)/build$(DEFAULT_BUILD); start=$$(date +%s); \
	for f in $(SUPPORT_SHARDS); do \
	  $(TARGET_BIN) +TEST=support +SUPPORT_FILE=$$f +SUPPORT_JOBS=$(SUPPORT_SHARD_JOBS) \
	    $(TARGET_PLUSARGS) > $$dir/support-$$f.log 2>&1 & \
	done; wait; \
	status=0; same=0; total=0; \
	for f in $(SUPPORT_SHARDS); do \
	  log=$$dir/support-$$f.log; grep -E '^(support miss|FAIL)' $$log; \
	  line=$$(grep -E '^support identity: [0-9]+ of [0-9]+ ' $$log); \
	  checks=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$log); \
	  echo "   shard $$f: $${line:-no support line} | $${checks:-no summary line}"; \
	  [[ "$$checks" =~ ' 0 failed' ]] || status=1; \
	  set -- $$line; same=$$((same + $${3:-0})); total=$$((total + $${5:-0})); \
	done; \
	echo "support identity on build $(DEFAULT_BUILD): $$same of $$total jobs, target 98 % of $$(( $(words $(SUPPORT_SHARDS)) * $(SUPPORT_SHARD_JOBS) ))"; \
	[ $$total = $$(( $(words $(SUPPORT_SHARDS)) * $(SUPPORT_SHARD_JOBS) )) ] && [ $$((same * 100)) -ge $$((total * 98)) ] || status=1; \
	echo "support: exit $$status after $$(( $$(date +%s) - start )) s"; exit $$status

crossing: $(TARGET_BIN)
	@log=$(TB_DIR)/build$(DEFAULT_BUILD)/crossing.log; start=$$(date +%s); \
	  $(TARGET_BIN) +TEST=crossing $(TARGET_PLUSARGS) > $$log 2>&1; rc=$$?; \
	  grep -E '^(crossing|LS crossing|  +[0-9.]+ |   SNR|FAIL)' $$log; \
	  grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$log || echo "no summary line in $$log"; \
	  echo "crossing: exit $$rc after $$(( $$(date +%s) - start )) s, log $$log"; exit $$rc

mutants:
	python3 dv/mutants/run.py --jobs $(JOBS)

# CI runs the mutants of every unit.
MUTANT_UNITS := job_mgr seq orth corr_array ls dict_store dma

mutants-ci:
	python3 dv/mutants/run.py --jobs $(JOBS) --units $(MUTANT_UNITS)

mutants-eqy:
	python3 dv/mutants/run.py --jobs $(JOBS) --eqy-only

# NETLIST SIMULATION (outside CI)
# The synthesized top of one build runs smoke in the testbench under Verilator and leaves
# reset from unknown state in Icarus. The netlist is not built here, because its synthesis
# is one of the long runs. It is the whole top if synth-unit wrote one, and otherwise the
# shell of make synth linked with the repeated modules' own netlists by
# make -C syn synth-linked.
NETLIST_BUILD ?= 1
NETLIST_RESULTS := build/syn/results/asap7
NETLIST_WHOLE := $(NETLIST_RESULTS)/omp_top/build$(NETLIST_BUILD)/1_2_yosys.v
NETLIST_LINKED := $(NETLIST_RESULTS)/omp_top/build$(NETLIST_BUILD)_linked/1_2_yosys.v
NETLIST ?= $(if $(wildcard $(NETLIST_WHOLE)),$(NETLIST_WHOLE),$(NETLIST_LINKED))
NETLIST_DIR := build/netlist
NETLIST_CYCLES ?= 200
NETLIST_TIMEOUT ?= 3600
FLOW_HOME ?= /opt/orfs/flow
ASAP7_DIR := $(FLOW_HOME)/platforms/asap7
ASAP7_LIBS := $(foreach g,AO INVBUF OA SIMPLE SEQ,\
	$(wildcard $(ASAP7_DIR)/lib/NLDM/asap7sc7p5t_$(g)_RVT_TT_nldm_*.lib*))
ASAP7_MODELS := $(wildcard $(ASAP7_DIR)/verilog/stdcell/*RVT*.v) $(ASAP7_DIR)/verilog/stdcell/empty.v
NETLIST_RAM_MODELS := $(shell cat syn/models/models.f)
NETLIST_TB_BIN := $(NETLIST_DIR)/tb/Vomp_tb_top
SUMMARY_LINE := ^[0-9]+ passed, [0-9]+ failed$$

.PHONY: netlist-sim netlist-reset netlist-smoke netlist-present

netlist-sim:
	@status=0; \
	  $(MAKE) --no-print-directory netlist-reset || status=1; \
	  $(MAKE) --no-print-directory netlist-smoke || status=1; \
	  echo "netlist-sim build $(NETLIST_BUILD): exit $$status"; exit $$status

netlist-present:
	@status=0; for f in $(NETLIST); do [ -s $$f ] || { echo "FAIL: no netlist $$f"; status=1; }; done; \
	  [ $$status = 0 ] || echo "make -C syn synth-linked BUILD=$(NETLIST_BUILD) writes the linked netlist"; \
	  exit $$status

# The flow's netlist on the cell models, from unknown flop and RAM state.
netlist-reset: netlist-present
	@mkdir -p $(NETLIST_DIR)
	@iverilog -g2012 -s omp_netlist_reset_tb -Idv/netlist -o $(NETLIST_DIR)/reset.vvp \
	  dv/netlist/omp_netlist_reset_tb.sv $(NETLIST) $(ASAP7_MODELS) $(NETLIST_RAM_MODELS) \
	  > $(NETLIST_DIR)/reset_compile.log 2>&1 || { tail -n 20 $(NETLIST_DIR)/reset_compile.log; exit 1; }
	@timeout $(NETLIST_TIMEOUT) vvp -n $(NETLIST_DIR)/reset.vvp +CYCLES=$(NETLIST_CYCLES) \
	  > $(NETLIST_DIR)/reset.log 2>&1; rc=$$?; \
	  grep -E '^FAIL|^control outputs' $(NETLIST_DIR)/reset.log; \
	  line=$$(grep -E '$(SUMMARY_LINE)' $(NETLIST_DIR)/reset.log | tail -n 1); \
	  if [ $$rc = 0 ] && [[ "$$line" =~ ^[1-9][0-9]*' passed, 0 failed'$$ ]]; then result=PASS; else result=FAIL; fi; \
	  echo "netlist reset, Icarus: $$result, $${line:-no summary line}, exit $$rc"; [ $$result = PASS ]

# Verilator cannot take the cell models, so dv/netlist/cell_functions.py writes each cell of
# the netlist as its Liberty function from the RVT libraries, in place and with the
# hierarchy kept. Cell instances are avoided because Verilator's inlining pass grew
# quadratically with their number. The lane and the orthogonalizer slice are hierarchical
# blocks (dv/netlist/netlist.vlt), so each is compiled once for all its instances. DFG is
# off because on a gate netlist it cost time and memory and doubled the C++, and module
# inlining is off so that the shell's units stay separate modules.
NETLIST_SIM := $(NETLIST_DIR)/omp_top_netlist.v
NETLIST_COMPILE_TIMEOUT ?= 3600

$(NETLIST_SIM): $(NETLIST) dv/netlist/cell_functions.py | netlist-present
	@mkdir -p $(@D)
	@python3 dv/netlist/cell_functions.py --netlist $(NETLIST) --out $@ --rename omp_top=omp_top_netlist \
	  $(ASAP7_LIBS) > $(NETLIST_DIR)/cells.log 2>&1 || { cat $(NETLIST_DIR)/cells.log; rm -f $@; exit 1; }

$(NETLIST_TB_BIN): $(NETLIST_SIM) dv/netlist/netlist.vlt dv/netlist/omp_top.sv dv/netlist/omp_netlist_ports.svh \
	rtl/omp_pkg.sv $(TB_SRCS) $(TB_INCS) $(MODEL_SRCS) $(MODEL_HDRS)
	@rm -rf $(@D)
	@mkdir -p $(@D)
	@echo "== compile testbench on the netlist, build $(NETLIST_BUILD)"
	@start=$$(date +%s); \
	  timeout $(NETLIST_COMPILE_TIMEOUT) $(VERILATOR_TB) --hierarchical -fno-inline -fno-dfg dv/netlist/netlist.vlt \
	  -GBUILD=$(NETLIST_BUILD) -DOMP_NETLIST -DOMP_NETLIST_BUILD=$(NETLIST_BUILD) \
	  -Idv/netlist -Mdir $(@D) --build-jobs $(JOBS) -CFLAGS "$(TB_OPT_SHORT)" -CFLAGS "-I$(CURDIR)/dv/model" \
	  rtl/omp_pkg.sv dv/netlist/omp_top.sv $(NETLIST_SIM) $(NETLIST_RAM_MODELS) \
	  $(TB_SRCS) $(abspath $(MODEL_SRCS)) > $(@D)/compile.log 2>&1; rc=$$?; \
	  echo "compile: exit $$rc after $$(( $$(date +%s) - start )) s"; \
	  [ $$rc = 0 ] || { tail -n 40 $(@D)/compile.log; rm -f $@; exit 1; }

netlist-smoke: netlist-present $(NETLIST_TB_BIN)
	@timeout $(NETLIST_TIMEOUT) $(NETLIST_TB_BIN) +TEST=smoke +SEED=$(SEED) +verilator+seed+$(SEED) \
	  +verilator+rand+reset+2 > $(NETLIST_DIR)/smoke.log 2>&1; rc=$$?; \
	  grep -E '^FAIL|^smoke job|^jobs:' $(NETLIST_DIR)/smoke.log; \
	  line=$$(grep -E '$(SUMMARY_LINE)' $(NETLIST_DIR)/smoke.log | tail -n 1); \
	  if [ $$rc = 0 ] && [[ "$$line" =~ ' 0 failed' ]]; then result=PASS; else result=FAIL; fi; \
	  echo "netlist smoke, Verilator: $$result, $${line:-no summary line}, exit $$rc"; [ $$result = PASS ]

# FORMAL
# Every proof must end in PASS. A failed, undecided or timed-out proof fails the target, and
# its log stays in build/formal/<proof>.
FORMAL_DIR := build/formal
FORMAL_PROOFS := $(patsubst dv/formal/%.sby,%,$(wildcard dv/formal/*.sby))
FORMAL_JOBS ?= 2
FORMAL_TIMEOUT ?= 600
FORMAL_RUNS := $(foreach p,$(FORMAL_PROOFS),formal-$(p))
.PHONY: formal $(FORMAL_RUNS)

formal:
	@start=$$(date +%s); status=0; \
	  $(MAKE) --no-print-directory -j$(FORMAL_JOBS) -k $(FORMAL_RUNS) || status=1; \
	  for p in $(FORMAL_PROOFS); do \
	    printf '%-10s %s\n' $$p "$$(cat $(FORMAL_DIR)/$$p.result 2>/dev/null || echo 'no result')"; \
	  done; \
	  echo "formal: exit $$status after $$(( $$(date +%s) - start )) s"; exit $$status

$(FORMAL_RUNS): formal-%:
	@mkdir -p $(FORMAL_DIR)
	@rm -f $(FORMAL_DIR)/$*.result
	@cd dv/formal && TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) sby -f -d ../../$(FORMAL_DIR)/$* $*.sby \
	  > ../../$(FORMAL_DIR)/$*.log 2>&1; rc=$$?; \
	  status=$$(cat ../../$(FORMAL_DIR)/$*/status 2>/dev/null | head -n 1); \
	  if [ $$rc = 0 ] && [ "$${status%% *}" = PASS ]; then echo PASS > ../../$(FORMAL_DIR)/$*.result; \
	  else echo "FAIL (exit $$rc, status $${status:-none})" > ../../$(FORMAL_DIR)/$*.result; \
	    grep -E 'failed assertion|summary|ERROR' ../../$(FORMAL_DIR)/$*.log | tail -n 8; exit 1; fi

clean:
	rm -rf build
