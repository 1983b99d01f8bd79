# ============================================================================
# Makefile : lint, test, elaboration, model and flow targets
# ============================================================================

SHELL := /bin/bash

RTL_DIR   ?= rtl
BUILD_DIR ?= build
JOBS      ?= $(shell nproc)
SEED      ?= 1

TOP           := cfx_top
TOP_LIST      := $(RTL_DIR)/cfx_top.f
MACRO_LIST    := $(RTL_DIR)/cfx_macros.f
WAIVERS       := $(RTL_DIR)/lint_waivers.vlt
SLANG_WAIVERS := $(wildcard $(RTL_DIR)/lint_waivers.slang)

# Every build list in rtl/ is linted and elaborated. Until cfx_top.v is in a
# list, its modules are checked as separate tops.
BUILD_LISTS = $(filter-out $(MACRO_LIST),$(wildcard $(RTL_DIR)/*.f))

# ---- Tools ------------------------------------------------------------------
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
RUMUR     ?= rumur
MURPHI_CC ?= gcc

# A compiler cache shared by every build in this checkout, mutant copies
# included, so that only the C++ a change touches is compiled again
ifneq ($(shell command -v ccache),)
export OBJCACHE   := ccache
export CCACHE_DIR ?= $(abspath build/ccache)
endif

VERILATOR_BUILD_JOBS ?= 2
VERILATOR_TEST_FLAGS := --main --exe --timing --assert --quiet -Wall -Wno-fatal \
                        --x-assign unique --x-initial unique \
                        -j $(VERILATOR_BUILD_JOBS) $(WAIVERS)
TEST_TIMEOUT         ?= 600

# Models whose build takes far longer than their tests are compiled without
# optimization. The initial blocks of the timer wheel and placement
# testbenches become single functions of many megabytes, on which the
# optimizer spends minutes.
QUICK_MODELS := timer timer_asap7 timer_small timer_mid host_header host_regs host_regs_small \
                host_queues host_queues_small common_fifo common_ram common_ram_asap7 \
                common_clock_gate login_default login_small login_asap7 lookup_asap7 \
                reclaim_default reclaim_small reclaim_asap7 rx_default rx_small rx_asap7 \
                axi_manager tx_payload1024 top_model place_default place_small place_asap7

# The sequence tracker testbench builds and runs faster at -O1 than at the
# default -Os.
O1_MODELS := tracker tracker_full
MODEL_TIMEOUT        ?= 300

.PHONY: all lint test elab model mutants synth pnr flow-check clean run-tests check-pool FORCE
.DELETE_ON_ERROR:

all: lint test elab

# ---- Test fragments ---------------------------------------------------------
# A fragment adds Verilator models and the tests that run them.
#   MODELS += <model>              <model>_TOP      testbench top module
#                                  <model>_SOURCES  testbench, checker, C files
#                                  <model>_LISTS    file lists, default cfx_top.f
#                                  <model>_FLAGS    extra Verilator options
#   TESTS  += <test>               <test>_MODEL     model to run, default <test>
#                                  <test>_ARGS      plusargs
#                                  <test>_SEED      seed, default SEED
# A test passes when its log has a line starting with PASS, no line starting
# with FAIL, no %Error or %Fatal, and the model exits with status 0.
MODELS :=
TESTS  :=

# Expected failing messages, one line each: <test> "<message>" <reason>. A
# listed test that fails with exactly its listed messages, no other failing
# line, no watchdog and no time-out is reported as XFAIL and does not fail the
# target (scripts/test_summary.py).
KNOWN_FAILURES := $(wildcard dv/*/expected_failures.txt)

include $(sort $(wildcard dv/unit/*/unit.mk)) $(sort $(wildcard dv/top/*.mk))
include dv/formal/formal.mk
include dv/coverage/coverage.mk

MODEL_DIR  := $(BUILD_DIR)/models
RESULT_DIR := $(BUILD_DIR)/tests

model_stamp = $(MODEL_DIR)/$(1)/built
test_model  = $(or $($(1)_MODEL),$(1))

model_options = $(if $(filter $(1),$(QUICK_MODELS)),OPT_FAST=-O0 OPT_SLOW=-O0) \
                $(if $(filter $(1),$(O1_MODELS)),OPT_FAST=-O1)
model_inputs  = $(VERILATOR_TEST_FLAGS) $($(1)_FLAGS) \
                --output-groups $(if $(filter $(1),$(GROUPED_MODELS)),$(MODEL_GROUPS),0) \
                $(addprefix -F ,$(or $($(1)_LISTS),$(TOP_LIST))) $($(1)_SOURCES) \
                --top-module $($(1)_TOP)

# The C++ of a model is compiled by a make that joins the job pool of this
# make, so one large model spreads over every free core. Outside a pool it
# takes VERILATOR_BUILD_JOBS cores. Each generated file is compiled on its own
# (--output-groups 0), because the initial blocks of some unit testbenches
# become single functions of several megabytes, and a group holding one of
# them takes minutes. A mutant then also recompiles only the files its unit
# changed. The top-level models, whose many files are even in size, are
# compiled in MODEL_GROUPS groups to save CPU time.
GROUPED_MODELS := top top_min top_mid
MODEL_GROUPS   := 8
compile_jobs = $(if $(findstring --jobserver,$(MAKEFLAGS)),,-j$(VERILATOR_BUILD_JOBS))

# Verilator regenerates and recompiles only what changed, so a model is always
# handed to it and the stamp records a clean build. The time file holds the
# wall, user and system seconds of both steps.
define model_rules
$(call model_stamp,$(1)): FORCE
	@mkdir -p $(MODEL_DIR)/$(1)
	@rm -f $$@
	@TIMEFORMAT='verilate %R %U %S'; \
	{ time $(VERILATOR) $(call model_inputs,$(1)) -Mdir $(MODEL_DIR)/$(1) -o V$(1) \
	  > $(MODEL_DIR)/$(1)/build.log 2>&1; } 2> $(MODEL_DIR)/$(1)/time \
	  || { echo "ERROR model $(1) did not build, see $(MODEL_DIR)/$(1)/build.log"; exit 1; }
	+@TIMEFORMAT='compile %R %U %S'; \
	{ time $(MAKE) --no-print-directory -C $(MODEL_DIR)/$(1) -f V$($(1)_TOP).mk $$(compile_jobs) \
	  $(call model_options,$(1)) >> $(MODEL_DIR)/$(1)/build.log 2>&1; } 2>> $(MODEL_DIR)/$(1)/time \
	  || { echo "ERROR model $(1) did not build, see $(MODEL_DIR)/$(1)/build.log"; exit 1; }
	@touch $$@

# Front end only, for a mutant decided before this model was needed
.PHONY: model-lint-$(1)
model-lint-$(1):
	@$(VERILATOR) --lint-only $(call model_inputs,$(1))
endef

# STOP_ON_FAIL makes a test that fails, other than as its listed known
# failure, fail its result rule, so that a make without -k starts no further
# test. The result file is kept.
ifdef STOP_ON_FAIL
.PRECIOUS: $(TESTS:%=$(RESULT_DIR)/%.result)
endif

define test_rules
$(RESULT_DIR)/$(1).result: $(call model_stamp,$(call test_model,$(1)))
	@mkdir -p $(RESULT_DIR)
	@timeout $(TEST_TIMEOUT) $(MODEL_DIR)/$(call test_model,$(1))/V$(call test_model,$(1)) \
	  +verilator+seed+$(or $($(1)_SEED),$(SEED)) +verilator+rand+reset+2 \
	  $($(1)_ARGS) > $(RESULT_DIR)/$(1).log 2>&1; \
	status=$$$$?; \
	if [ $$$$status -eq 0 ] && grep -q '^PASS' $(RESULT_DIR)/$(1).log \
	  && ! grep -qE '^FAIL|%Error|%Fatal' $(RESULT_DIR)/$(1).log; then \
	  echo "PASS $(1)" > $$@; \
	else \
	  echo "FAIL $(1) (exit $$$$status, see $(RESULT_DIR)/$(1).log)" > $$@; \
	fi; \
	cat $$@$(if $(STOP_ON_FAIL),; scripts/test_summary.py --results $(RESULT_DIR) \
	  $(addprefix --list ,$(KNOWN_FAILURES)) $(1) > /dev/null)
endef

$(foreach model,$(MODELS),$(eval $(call model_rules,$(model))))
$(foreach test,$(TESTS),$(eval $(call test_rules,$(test))))

# ---- Job pool ---------------------------------------------------------------
# Every check is split into jobs that each write a result file and never fail.
# The checks named on one command line share one pool of JOBS jobs, so that no
# core waits for a check to end, and each check then reads its own results.
# The pool starts jobs in the order of POOL_FILES, longest chains first.
CHECK_GOALS := $(or $(MAKECMDGOALS),all) $(if $(filter all,$(or $(MAKECMDGOALS),all)),lint test elab)

goal_tests  = $(filter $(1) $(1)_%,$(TESTS))
POOL_TESTS := $(sort $(if $(filter test,$(CHECK_GOALS)),$(TESTS)) \
                     $(if $(filter run-tests,$(CHECK_GOALS)),$(SELECTED)) \
                     $(foreach goal,$(filter test-%,$(CHECK_GOALS)),$(call goal_tests,$(goal:test-%=%))))

# The longest tests start first, longest to shortest (CPU seconds of one
# run), then the builds of the models with the longest single compile, and
# the tests of those models. A mutant runs its target's long tests last.
SLOW_TESTS  := top_timeout_tick_max top_wide top_wide_reclaim tracker_full top_wide_seed4 \
               top_rate top_wide_seed3 top_wide_frames place_small top_wide_seed2 tx_longest \
               top_timeout_bound top_model_s12 top_tx_length_max top_r8_axi_headroom \
               place_small_empty_errors top_r11_write_latency top_aborted_highest \
               top_lookup_stall_delete place_asap7 tx_rate_small place_default place_default_seed2
SLOW_MODELS := tracker_full tracker top lookup_small lookup_default top_mid top_min place_small \
               place_default place_asap7 timer_asap7 timer timer_small timer_mid tx
ordered_tests = $(foreach test,$(SLOW_TESTS),$(filter $(test),$(1))) \
                $(foreach model,$(SLOW_MODELS),$(foreach test,$(filter-out $(SLOW_TESTS),$(1)), \
                  $(if $(filter $(model),$(call test_model,$(test))),$(test)))) \
                $(foreach test,$(filter-out $(SLOW_TESTS),$(1)), \
                  $(if $(filter $(SLOW_MODELS),$(call test_model,$(test))),,$(test)))

check_requested = $(filter $(1),$(CHECK_GOALS))
list_names      = $(basename $(notdir $(BUILD_LISTS)))

LINT_FILES   = $(if $(call check_requested,lint), \
                 $(foreach name,$(list_names),$(BUILD_DIR)/lint/$(name).verilator $(BUILD_DIR)/lint/$(name).slang))
ELAB_FILES   = $(if $(call check_requested,elab),$(list_names:%=$(BUILD_DIR)/elab/%.result))
TEST_FILES   = $(patsubst %,$(RESULT_DIR)/%.result,$(strip $(call ordered_tests,$(POOL_TESTS))))

POOL_MODELS  = $(foreach test,$(POOL_TESTS),$(call test_model,$(test)))
POOL_FILES = $(filter $(SLOW_TESTS:%=$(RESULT_DIR)/%.result),$(TEST_FILES)) \
             $(foreach model,$(filter $(POOL_MODELS),$(SLOW_MODELS)),$(call model_stamp,$(model))) $(ELAB_FILES) \
             $(MUTANT_FILES) $(FORMAL_FILES) $(LINT_FILES) \
             $(filter-out $(SLOW_TESTS:%=$(RESULT_DIR)/%.result),$(TEST_FILES))

.PHONY: check-pool
check-pool:
	@rm -f $(POOL_FILES)
	-+@$(if $(strip $(POOL_FILES)),$(MAKE) --no-print-directory -k \
	  $(if $(findstring --jobserver,$(MAKEFLAGS)),,-j$(JOBS)) $(POOL_FILES))

# Prints the failing results of a check; a missing result fails as well
define check_summary
	@status=0; passed=0; \
	for result in $(2); do \
	  if head -1 $$result 2> /dev/null | grep -q '^PASS'; then \
	    passed=$$((passed + 1)); \
	  else \
	    cat $$result 2> /dev/null | grep . || echo "FAIL $(1): no result $$result"; \
	    status=1; \
	  fi; \
	done; \
	echo "$(1): $$passed of $(words $(2)) passed"; \
	exit $$status
endef

# ---- test -------------------------------------------------------------------
# `make test` runs every test, `make test-<name>` the tests named <name> or
# starting with <name>_, `make run-tests SELECTED=...` the tests listed.
# Results are counted from the result files, so a test whose model did not
# build or that crashed counts as failed.
test_summary = test -n "$(strip $(1))" || { echo "FAIL no test selected"; exit 1; }; \
               scripts/test_summary.py --results $(RESULT_DIR) \
               $(addprefix --list ,$(KNOWN_FAILURES)) $(1)

test: check-pool
	@$(call test_summary,$(TESTS))

test-%: check-pool
	@$(call test_summary,$(call goal_tests,$*))

run-tests: check-pool
	@$(call test_summary,$(SELECTED))

# ---- lint -------------------------------------------------------------------
# Every build list in rtl/ is linted. Until cfx_top.v is in a list, its
# modules are checked as separate tops.
lint_top = $(if $(shell grep -qE '(^|/)$(TOP)\.v' $(RTL_DIR)/$(1).f && echo y),$(2),$(3))

$(BUILD_DIR)/lint/%.verilator: FORCE
	@mkdir -p $(@D)
	@if $(VERILATOR) --lint-only --quiet -Wall $(WAIVERS) -F $(RTL_DIR)/$*.f \
	  $(call lint_top,$*,--top-module $(TOP),-Wno-MULTITOP) > $@.log 2>&1; then \
	  echo "PASS lint verilator $(RTL_DIR)/$*.f" > $@; \
	else \
	  { echo "FAIL lint verilator $(RTL_DIR)/$*.f, see $@.log"; head -20 $@.log; } > $@; \
	fi; \
	cat $@

$(BUILD_DIR)/lint/%.slang: FORCE
	@mkdir -p $(@D)
	@if $(SLANG) -q -Wextra -Werror $(addprefix -f ,$(SLANG_WAIVERS)) -F $(RTL_DIR)/$*.f \
	  $(call lint_top,$*,--top $(TOP)) > $@.log 2>&1; then \
	  echo "PASS lint slang $(RTL_DIR)/$*.f" > $@; \
	else \
	  { echo "FAIL lint slang $(RTL_DIR)/$*.f, see $@.log"; head -20 $@.log; } > $@; \
	fi; \
	cat $@

lint: check-pool
	@test -n "$(BUILD_LISTS)" || { echo "FAIL lint: no file list in $(RTL_DIR)"; exit 1; }
	$(call check_summary,lint,$(LINT_FILES))

# ---- elab -------------------------------------------------------------------
$(BUILD_DIR)/elab/%.result: FORCE
	@mkdir -p $(@D)
	@if ELAB_LIST=$(RTL_DIR)/$*.f ELAB_TOP=$(call lint_top,$*,$(TOP)) ELAB_DIR=$(@D)/$* \
	  $(YOSYS) -q -l $(@D)/$*.log -c syn/elab.tcl > $(@D)/$*.out 2>&1; then \
	  echo "PASS elab $(RTL_DIR)/$*.f" > $@; \
	else \
	  { echo "FAIL elab $(RTL_DIR)/$*.f, see $(@D)/$*.log"; head -20 $(@D)/$*.out; } > $@; \
	fi; \
	cat $@

elab: check-pool
	@test -n "$(BUILD_LISTS)" || { echo "FAIL elab: no file list in $(RTL_DIR)"; exit 1; }
	$(call check_summary,elab,$(ELAB_FILES))

# ---- mutants ----------------------------------------------------------------
# Every enabled row of the mutant table is one job of the pool, run by
# scripts/mutants_run.sh, the units with the longest builds and tests first.
# MUTANT_SELECT names rows to run in place of the enabled ones.
MUTANT_DIR   := $(BUILD_DIR)/mutants
MUTANT_UNITS := tracker tx place lookup timer host reclaim rx login axi common

ifneq ($(call check_requested,mutants)$(filter $(MUTANT_DIR)/%/status,$(MAKECMDGOALS)),)
MUTANT_ROWS := $(shell scripts/mutants_run.sh --list $(MUTANT_SELECT))
endif
mutant_id    = $(word 1,$(subst :, ,$(1)))
mutant_unit  = $(word 2,$(subst :, ,$(1)))
MUTANT_IDS   = $(foreach unit,$(MUTANT_UNITS),$(foreach row,$(MUTANT_ROWS), \
                 $(if $(filter $(unit),$(call mutant_unit,$(row))),$(call mutant_id,$(row))))) \
               $(foreach row,$(MUTANT_ROWS), \
                 $(if $(filter $(call mutant_unit,$(row)),$(MUTANT_UNITS)),,$(call mutant_id,$(row))))
MUTANT_FILES = $(if $(call check_requested,mutants),$(MUTANT_IDS:%=$(MUTANT_DIR)/%/status))

$(MUTANT_DIR)/%/status: FORCE
	+@MUTANT_DIR=$(MUTANT_DIR) scripts/mutants_run.sh --one $*

mutants: check-pool
	@MUTANT_DIR=$(MUTANT_DIR) scripts/mutants_run.sh --report $(strip $(MUTANT_IDS))

# The tests of test-<name> as a mutant runs them, one line per model in build
# order: the model, then its tests, the short ones first
mutant_model_tests = $(strip $(foreach test,$(2),$(if $(filter $(1),$(call test_model,$(test))),$(test))))
mutant_plan        = $(foreach model,$(MODELS),$(if $(call mutant_model_tests,$(model),$(1)), \
                       "$(model) $(filter-out $(SLOW_TESTS),$(call mutant_model_tests,$(model),$(1))) \
                       $(filter $(SLOW_TESTS),$(call mutant_model_tests,$(model),$(1)))"))

.PHONY: mutant-plan-%
mutant-plan-%:
	@printf '%s\n' $(strip $(call mutant_plan,$(call goal_tests,$*)))

# A mutant starts once the models of its target are built from the product
# RTL. Only the files of the mutated unit then differ, and the compiler cache
# supplies the rest, among them the testbench functions that take longest.
mutant_models = $(foreach model,$(MODELS),$(if $(call mutant_model_tests,$(model),$(call goal_tests,$(1))),$(model)))
$(foreach row,$(if $(OBJCACHE),$(MUTANT_ROWS)), \
  $(eval $(MUTANT_DIR)/$(call mutant_id,$(row))/status: \
    $(foreach model,$(call mutant_models,$(patsubst test-%,%,$(word 3,$(subst :, ,$(row))))), \
      $(call model_stamp,$(model)))))

# ---- model ------------------------------------------------------------------
# Murphi models, each checked by rumur within MODEL_TIMEOUT seconds and
# MODEL_MEMORY_KB of virtual memory
MURPHI_MODELS := $(sort $(wildcard model/*.m))
-include model/Makefile.inc

model:
	@test -n "$(MURPHI_MODELS)" || { echo "FAIL model: no Murphi model in model/"; exit 1; }
	@mkdir -p $(BUILD_DIR)/murphi
	@status=0; \
	for source in $(MURPHI_MODELS); do \
	  name=$$(basename $$source .m); \
	  out=$(BUILD_DIR)/murphi/$$name; \
	  case $$name in \
	    sequence_rules) flags="$(RUMUR_FLAGS_sequence_rules)";; \
	    context_pipeline) flags="$(RUMUR_FLAGS_context_pipeline)";; \
	    *) flags="";; \
	  esac; \
	  if $(RUMUR) $$flags --output $$out.c $$source \
	    && $(MURPHI_CC) -std=c11 -O2 -mcx16 -o $$out $$out.c -lpthread \
	    && (ulimit -v $(MODEL_MEMORY_KB) && timeout $(MODEL_TIMEOUT) $$out) > $$out.log 2>&1; then \
	    echo "PASS model $$name"; \
	  else \
	    echo "FAIL model $$name, see $$out.log"; status=1; \
	  fi; \
	done; \
	exit $$status

# ---- synth and pnr ----------------------------------------------------------
# OpenROAD flow on syn/config.mk, with its output under build/flow. ABC hangs
# where TERM is unset or dumb and where TMPDIR is long, so both are set here.
# SYNTH_TOP names one unit to synthesize and time alone, under
# build/flow_<unit> and build/synth_<unit>, with the ports of that unit under the block's port delays.
SYNTH_TOP ?= $(TOP)
SYNTH_UNIT = $(if $(filter-out $(TOP),$(SYNTH_TOP)),_$(SYNTH_TOP))
SYNTH_DIR  = $(BUILD_DIR)/flow$(SYNTH_UNIT)
SYNTH_OUT  = $(BUILD_DIR)/synth$(SYNTH_UNIT)

FLOW_ENV  := TMPDIR=/tmp TERM=xterm
FLOW_MAKE := $(FLOW_ENV) $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
             DESIGN_CONFIG=$(abspath syn/config.mk) \
             WORK_HOME=$(abspath $(SYNTH_DIR)) \
             DESIGN_NAME=$(SYNTH_TOP) \
             NUM_CORES=$(JOBS)
FLOW_RESULTS = $(SYNTH_DIR)/results/asap7/$(SYNTH_TOP)/base
FLOW_REPORTS = $(SYNTH_DIR)/reports/asap7/$(SYNTH_TOP)/base
SYNTH_REPORT = $(SYNTH_OUT)/report.txt

flow-check:
	@test -f "$(FLOW_HOME)/Makefile" || { echo "FAIL: FLOW_HOME does not hold the OpenROAD flow"; exit 1; }

# Cells and area per unit from the flow's statistics, and the setup endpoints
# of the synthesized netlist at the slow corner, read by scripts/synth_report.py
synth: flow-check
	@$(FLOW_MAKE) synth
	@mkdir -p $(SYNTH_OUT)
	@libs=$$($(FLOW_MAKE) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p'); \
	  test -n "$$libs" || { echo "FAIL synth: no slow-corner libraries"; exit 1; }; \
	  CFX_LIBS="$$libs" CFX_NETLIST=$(FLOW_RESULTS)/1_2_yosys.v CFX_TOP=$(SYNTH_TOP) \
	  CFX_SDC=$(FLOW_RESULTS)/1_synth.sdc CFX_ENDPOINT_COUNT=1000000 CFX_PATH_COUNT=10 \
	  sta -no_init -exit syn/synth_timing.tcl > $(SYNTH_OUT)/timing.log 2>&1 \
	  || { echo "FAIL synth: sta failed, see $(SYNTH_OUT)/timing.log"; exit 1; }
	@python3 scripts/synth_report.py --top $(SYNTH_TOP) $(FLOW_REPORTS)/synth_stat.txt \
	  $(SYNTH_OUT)/timing.log > $(SYNTH_REPORT) \
	  || { cat $(SYNTH_REPORT); exit 1; }
	@sed -n '1,/^Worst setup paths/p' $(SYNTH_REPORT)
	@echo "PASS synth, report in $(SYNTH_REPORT)"

# ---- pnr --------------------------------------------------------------------
# The default block is far past 40,000 cells, so the flow lays out units of the
# default build one by one, each from syn/config.mk and syn/constraint.sdc with
# DESIGN_NAME set to the unit, under build/pnr/<unit>. Each layout must be
# fully routed with no router DRC violation and no negative setup or hold
# slack at WC and BC (syn/pnr_check.tcl). The unit netlists must then pass a
# top-level test in place of their RTL, and the synthesized block of make
# synth must leave reset from X with every control output known.
PNR_UNITS ?= cfx_regs cfx_axi_manager
PNR_DIR   := $(BUILD_DIR)/pnr

pnr_flow    = $(FLOW_ENV) $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
              DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(abspath $(PNR_DIR))/$(1) \
              DESIGN_NAME=$(1) NUM_CORES=$(JOBS)
pnr_results = $(PNR_DIR)/$(1)/results/asap7/$(1)/base

pnr: flow-check
	@status=0; \
	for unit in $(PNR_UNITS); do \
	  results=$(call pnr_results,$$unit); \
	  mkdir -p $(PNR_DIR)/$$unit; \
	  if ! $(call pnr_flow,$$unit) finish > $(PNR_DIR)/$$unit/flow.log 2>&1; then \
	    echo "FAIL pnr $$unit: the flow stopped, see $(PNR_DIR)/$$unit/flow.log"; status=1; continue; \
	  fi; \
	  wc=$$($(call pnr_flow,$$unit) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p'); \
	  bc=$$($(call pnr_flow,$$unit) print-BC_LIB_FILES | sed -n 's/^BC_LIB_FILES: //p'); \
	  CFX_UNIT=$$unit CFX_WC_LIBS="$$wc" CFX_BC_LIBS="$$bc" \
	    CFX_ODB=$$results/6_final.odb CFX_SDC=$$results/6_final.sdc \
	    CFX_SPEF=$$results/6_final.spef \
	    CFX_DRC_REPORT=$(PNR_DIR)/$$unit/reports/asap7/$$unit/base/5_route_drc.rpt \
	    openroad -no_init -no_splash -exit syn/pnr_check.tcl > $(PNR_DIR)/$$unit/check.log 2>&1; \
	  check=$$?; \
	  grep -E '^(PASS|FAIL) pnr' $(PNR_DIR)/$$unit/check.log; \
	  if [ $$check -ne 0 ] || ! grep -q '^PASS pnr' $(PNR_DIR)/$$unit/check.log; then \
	    echo "FAIL pnr $$unit: check failed, see $(PNR_DIR)/$$unit/check.log"; status=1; \
	  fi; \
	done; \
	$(MAKE) --no-print-directory gate-test || status=1; \
	$(MAKE) --no-print-directory gate-reset || status=1; \
	if [ $$status -eq 0 ]; then echo "PASS pnr"; else echo "FAIL pnr"; fi; \
	exit $$status

include dv/gate/gate.mk

# ---- clean ------------------------------------------------------------------
clean:
	rm -rf $(BUILD_DIR)

FORCE:
