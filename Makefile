# ============================================================================
# Makefile : lint, tests and elaboration check
# ============================================================================

SHELL         := bash
.SHELLFLAGS   := -eu -o pipefail -c
.DEFAULT_GOAL := all

# ----------------------------------------------------------------------------
# Design and settings
# ----------------------------------------------------------------------------
TOP           := rdq_top
TOP_LIST      := rtl/rdq_top.f
CHK_LIST      := rtl/rdq_chk.f
INCLUDE       := rtl/include
LINT_DIR      := rtl/lint
BUILD         := build

PYTHON        ?= python3
JOBS          ?= $(shell nproc 2>/dev/null || echo 2)
PARALLEL      := $(if $(filter -j%,$(MAKEFLAGS)),,-j$(JOBS))
LINT_TIMEOUT  ?= 600
TEST_TIMEOUT  ?= 900

CHECK         := $(PYTHON) dv/check_results.py

# Long runs first
# Test modules named here start ahead of the others, longest first, so that
# the runs that end a parallel build are short ones. The list only orders
# the runs: a module missing from it still runs, after those named.
LONG_RUNS     := test_top_dfma test_top_arith test_top_xcv test_dmul test_top_edges test_top_mul \
                 test_top_random test_pipe test_top_ordering test_bdiv test_top_div test_top_review \
                 test_top_ops test_ddiv test_rnd test_top_corner test_rf_random \
                 test_top_early_ack test_bmul_fma test_unp test_top_mem test_top_retire \
                 test_bmul_cvt test_top_perf test_bmul_chain test_top_cover \
                 test_top_review_retire test_add test_top_reset test_pak test_top_trap \
                 test_top_sequences test_top_datapath
long_first     = $(foreach run,$(LONG_RUNS),$(filter %/$(run)/results.xml,$(1))) \
                 $(filter-out $(foreach run,$(LONG_RUNS),%/$(run)/results.xml),$(1))

include tools/tools.mk
include tools/synth.mk
include tools/pnr.mk
include tools/equiv.mk

# ----------------------------------------------------------------------------
# Helpers
# ----------------------------------------------------------------------------
need_tools = for tool in $(1); do command -v $$tool >/dev/null || \
             { echo "$$tool is not installed, so this check cannot run"; exit 1; }; done
need_file  = test -f $(1) || { echo "$(1) is missing, so this check cannot run"; exit 1; }

# Run every results target, then judge them all in one summary. The caller
# sets status=0 first and exits with it.
run_and_check = $(MAKE) --no-print-directory -k $(PARALLEL) $(1) || status=1; \
                $(CHECK) $(1) || status=1

.PHONY: all lint lint-top lint-chk lint-xtab test test-model test-unit test-units \
        test-top sweep gls elab mutants formal format xcv-tables xcv-search dsqrt-bounds clean FORCE

all: lint test elab

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------
VERILATOR_LINT = timeout $(LINT_TIMEOUT) verilator -Wall --lint-only \
                 +1364-2005ext+v +1800-2017ext+sv -I$(INCLUDE) --top-module $(TOP)
SLANG_LINT     = timeout $(LINT_TIMEOUT) slang --top $(TOP) -I$(INCLUDE) \
                 -Wextra -Werror -f $(LINT_DIR)/slang.f \
                 --map-keyword-version 1364-2005+$(CURDIR)/rtl/*.v,$(CURDIR)/$(INCLUDE)/*.vh

lint: lint-top lint-chk lint-xtab

lint-top:
	@$(call need_tools,verilator slang)
	@$(call need_file,$(TOP_LIST))
	mkdir -p $(BUILD)/lint
	$(VERILATOR_LINT) $(LINT_DIR)/rdq.vlt -f $(TOP_LIST) 2>&1 | tee $(BUILD)/lint/verilator_top.log
	$(SLANG_LINT) -f $(TOP_LIST) 2>&1 | tee $(BUILD)/lint/slang_top.log

lint-chk:
	@$(call need_tools,verilator slang)
	@$(call need_file,$(TOP_LIST))
	@$(call need_file,$(CHK_LIST))
	mkdir -p $(BUILD)/lint
	$(VERILATOR_LINT) $(LINT_DIR)/rdq.vlt $(LINT_DIR)/rdq_chk.vlt -f $(TOP_LIST) -f $(CHK_LIST) \
	    2>&1 | tee $(BUILD)/lint/verilator_chk.log
	$(SLANG_LINT) -f $(TOP_LIST) -f $(CHK_LIST) 2>&1 | tee $(BUILD)/lint/slang_chk.log

# Conversion table
# The committed ROM must match a fresh run of its generator and its own
# definition. It is also linted alone, because lint of the top skips it
# while no module instantiates it.
lint-xtab:
	@$(call need_tools,verilator slang)
	@$(call need_file,$(XCV_TABLE))
	mkdir -p $(BUILD)/xcv
	$(PYTHON) $(XCV_GEN) -o $(BUILD)/xcv/rdq_bmul_xtab.v
	@cmp -s $(BUILD)/xcv/rdq_bmul_xtab.v $(XCV_TABLE) || \
	    { echo "$(XCV_TABLE) is not the output of $(XCV_GEN)"; exit 1; }
	$(PYTHON) $(XCV_GEN) --check $(XCV_TABLE)
	timeout $(LINT_TIMEOUT) verilator -Wall --lint-only +1364-2005ext+v -I$(INCLUDE) \
	    --top-module rdq_bmul_xtab $(LINT_DIR)/rdq.vlt $(XCV_TABLE)
	timeout $(LINT_TIMEOUT) slang --top rdq_bmul_xtab -I$(INCLUDE) -Wextra -Werror \
	    -f $(LINT_DIR)/slang.f --map-keyword-version 1364-2005+$(CURDIR)/$(XCV_TABLE),$(CURDIR)/$(INCLUDE)/*.vh \
	    $(XCV_TABLE)

# ----------------------------------------------------------------------------
# Conversion table and worst-case search
# ----------------------------------------------------------------------------
# The search does not run in CI. It takes about six minutes on two processes
# and rewrites its results and the directed case files.
XCV_GEN         := rtl/gen/rdq_xcv_tables.py
XCV_TABLE       := rtl/rdq_bmul_xtab.v
XCV_SEARCH      := rtl/gen/rdq_xcv_search.py
XCV_SEARCH_JOBS ?= 2

xcv-tables:
	$(PYTHON) $(XCV_GEN) -o $(XCV_TABLE)

xcv-search:
	$(PYTHON) $(XCV_SEARCH) --jobs $(XCV_SEARCH_JOBS)

# Square root selection
# An exact check of the decimal square root's thresholds and first-digit
# table, outside CI because it takes about a minute.
DSQRT_BOUNDS    := rtl/gen/rdq_dsqrt_bounds.py

dsqrt-bounds:
	$(PYTHON) $(DSQRT_BOUNDS)

# ----------------------------------------------------------------------------
# Model tests
# ----------------------------------------------------------------------------
MODEL_RESULTS := $(BUILD)/model/results.xml

# pytest exits with 1 when tests fail, which the results file already says.
# Any other non-zero code is an error of the run and is kept for the check.
$(MODEL_RESULTS): FORCE
	@rm -f $@ $(@D)/exit_status
	@test -d dv/model/tests || { echo "dv/model/tests is missing"; exit 1; }
	mkdir -p $(@D)
	status=0; \
	PYTHONPATH=dv/model$${PYTHONPATH:+:$$PYTHONPATH} timeout $(TEST_TIMEOUT) \
	    $(PYTHON) -m pytest -p no:cacheprovider -q dv/model/tests --junitxml=$@ \
	    || status=$$?; \
	if [ $$status -gt 1 ]; then echo $$status > $(@D)/exit_status; fi

test-model:
	@status=0; $(call run_and_check,$(MODEL_RESULTS)); exit $$status

# ----------------------------------------------------------------------------
# Unit testbenches
# ----------------------------------------------------------------------------
UNITS := $(patsubst dv/units/%/unit.mk,%,$(wildcard dv/units/*/unit.mk))

define unit_rules
UNIT_TOP   :=
UNIT_SRCS  :=
UNIT_TESTS :=
include dv/units/$(1)/unit.mk
$(1)_TOP     := $$(UNIT_TOP)
$(1)_SRCS    := $$(UNIT_SRCS)
$(1)_RESULTS := $$(foreach test,$$(UNIT_TESTS),$(BUILD)/units/$(1)/$$(test)/results.xml)
$(1)_ERROR   := $$(if $$(and $$(UNIT_TOP),$$(UNIT_SRCS),$$(UNIT_TESTS)),,\
                dv/units/$(1)/unit.mk must set UNIT_TOP, UNIT_SRCS and UNIT_TESTS)

$(BUILD)/units/$(1)/%/results.xml: FORCE
	@rm -f $$@ $$(@D)/exit_status
	@$$(call need_tools,$$(SIM_TOOL))
	$$(SIM_RUN) $$(@D) $$($(1)_TOP) $$* dv/units/$(1) -I$(INCLUDE) $$($(1)_SRCS)
endef
$(foreach unit,$(UNITS),$(eval $(call unit_rules,$(unit))))

UNIT_RESULTS := $(foreach unit,$(UNITS),$($(unit)_RESULTS))
UNIT_ERRORS  := $(strip $(foreach unit,$(UNITS),$($(unit)_ERROR)))

test-unit:
	@$(if $(filter $(UNIT),$(UNITS)),,echo "UNIT=$(UNIT) has no dv/units/<unit>/unit.mk \
	    (found: $(or $(UNITS),none))"; exit 1)
	@$(if $($(UNIT)_ERROR),echo "$($(UNIT)_ERROR)"; exit 1)
	@status=0; $(call run_and_check,$($(UNIT)_RESULTS)); exit $$status

test-units:
	@$(if $(UNIT_ERRORS),echo "$(UNIT_ERRORS)"; exit 1)
	@$(if $(UNITS),,echo "no unit testbench found in dv/units"; exit 1)
	@status=0; $(call run_and_check,$(call long_first,$(UNIT_RESULTS))); exit $$status

# ----------------------------------------------------------------------------
# Top-level tests
# ----------------------------------------------------------------------------
TOP_TESTS   := $(patsubst dv/tb/%.py,%,$(wildcard dv/tb/test_*.py))
TOP_RESULTS := $(foreach test,$(TOP_TESTS),$(BUILD)/top/$(test)/results.xml)

$(BUILD)/top/%/results.xml: FORCE
	@rm -f $@ $(@D)/exit_status
	@$(call need_tools,$(SIM_TOOL))
	@$(call need_file,$(TOP_LIST))
	@$(call need_file,$(CHK_LIST))
	$(SIM_RUN) $(@D) $(TOP) $* dv/tb $(FAULT_FLAGS) -I$(INCLUDE) -f $(TOP_LIST) -f $(CHK_LIST)

# Fault tests
# These modules inject faults, so they are compiled with RDQ_FAULT_RUN,
# which turns off the checkers' datapath assertions that an injected fault
# can fire. The protocol assertions stay on.
FAULT_TESTS := $(filter test_top_err_% test_top_iss_errors,$(TOP_TESTS))
FAULT_FLAGS :=
$(foreach test,$(FAULT_TESTS),\
    $(eval $(BUILD)/top/$(test)/results.xml: FAULT_FLAGS = $$(call sim_define,RDQ_FAULT_RUN)))

# Random start state
# These modules run a second time with every flop of rdq_top starting from a
# random value instead of X, so that nothing relies on an initial value.
RANDOM_STATE_TESTS   := $(filter test_top_basic test_top_reset,$(TOP_TESTS))
RANDOM_STATE_RESULTS := $(foreach test,$(RANDOM_STATE_TESTS),\
                        $(BUILD)/top_random_state/$(test)/results.xml)
TOP_RESULTS          += $(RANDOM_STATE_RESULTS)

$(BUILD)/top_random_state/%/results.xml: FORCE
	@rm -f $@ $(@D)/exit_status
	@$(call need_tools,$(SIM_TOOL))
	@$(call need_file,$(TOP_LIST))
	@$(call need_file,$(CHK_LIST))
	$(SIM_RUN) $(@D) $(TOP) $* dv/tb $(SIM_RANDOM_STATE) -I$(INCLUDE) -f $(TOP_LIST) -f $(CHK_LIST)

test-top:
	@$(if $(TOP_TESTS),,echo "no top-level test module (dv/tb/test_*.py) found"; exit 1)
	@status=0; $(call run_and_check,$(call long_first,$(TOP_RESULTS))); exit $$status

# ----------------------------------------------------------------------------
# Gate-level simulation
# ----------------------------------------------------------------------------
# The synthesized top runs the start from X and one random stream that mixes
# pipeline, multiply, divide and memory operations. Known failures are not
# waived here.
GLS_NETLIST    ?= $(BUILD)/synth/$(TOP)/$(TOP).v
GLS_RANDOM_OPS ?= 400
GLS_TIMEOUT    ?= 7200
GLS_TESTS      := test_top_xstart test_top_random
GLS_RESULTS    := $(foreach test,$(GLS_TESTS),$(BUILD)/gls/$(test)/results.xml)
GLS_FILTER_test_top_random := test_random_mixed

$(BUILD)/synth/$(TOP)/$(TOP).v:
	$(MAKE) --no-print-directory synth

$(BUILD)/gls/%/results.xml: SIM_TIMEOUT = $(GLS_TIMEOUT)
$(BUILD)/gls/%/results.xml: $(GLS_NETLIST) FORCE
	@rm -f $@ $(@D)/exit_status
	@$(call need_tools,$(SIM_TOOL))
	@$(if $(filter %.v,$(GLS_CELLS)),,echo "no cell models in $(GLS_CELL_DIR)"; exit 1)
	RDQ_NETLIST=1 RDQ_RANDOM_OPS=$(GLS_RANDOM_OPS) \
	    $(if $(GLS_FILTER_$*),COCOTB_TEST_FILTER=$(GLS_FILTER_$*)) \
	    $(SIM_RUN) $(@D) $(TOP) $* dv/tb \
	    $(GLS_SIM_FLAGS) $(GLS_CELLS) $(abspath $(GLS_NETLIST))

gls:
	@status=0; \
	$(MAKE) --no-print-directory -k $(PARALLEL) $(GLS_RESULTS) || status=1; \
	$(CHECK) --known /dev/null $(GLS_RESULTS) || status=1; \
	exit $$status

include dv/coverage.mk
include dv/formal/formal.mk
include dv/faults/faults.mk

# ----------------------------------------------------------------------------
# All tests
# ----------------------------------------------------------------------------
# Missing unit testbenches are only reported, while missing model or
# top-level tests fail the target.
test:
	@status=0; \
	$(if $(UNITS),,echo "no unit testbench found in dv/units";) \
	$(if $(UNIT_ERRORS),echo "$(UNIT_ERRORS)"; status=1;) \
	$(if $(TOP_TESTS),,echo "no top-level test module (dv/tb/test_*.py) found"; status=1;) \
	$(call run_and_check,$(call long_first,$(MODEL_RESULTS) $(UNIT_RESULTS) $(TOP_RESULTS))); \
	exit $$status

# ----------------------------------------------------------------------------
# Seed sweep
# ----------------------------------------------------------------------------
# The random top-level tests run once per seed, outside the test targets. A
# module:filter entry runs only the tests of that module matching the filter.
# The sweep runs the random streams at SWEEP_RANDOM_OPS operations, longer
# than the bench default that the test targets use, and at that length the
# decimal FMA and square root grids run whole instead of sampled.
SWEEP_SEEDS      ?= $(shell seq 1 20)
SWEEP_RANDOM_OPS ?= 20000
SWEEP_TESTS      ?= test_top_random test_top_early_ack:test_early_ack_random \
                    test_top_mem:test_mem_random|test_mem_errors \
                    test_top_mul:test_mul_random|test_mul_mix \
                    test_top_ops:test_ops_random test_top_div:test_div_random \
                    test_top_retire:test_retire_patterns|test_retire_across_trap \
                    test_top_reset:test_reset_mid_traffic \
                    test_top_ordering:test_random_pool \
                    test_top_xcv:test_xcv_random|test_xcv_exponent_sweep \
                    test_top_dfma:test_dfma_random|test_dfma_alignment|test_dfma_preferred_exponent|test_dfma_cancellation|test_dsqrt_values|test_dfma_trap_enables
SWEEP_BUILD   := $(BUILD)/sweep
SWEEP_MODULES := $(foreach entry,$(SWEEP_TESTS),$(firstword $(subst :, ,$(entry))))
SWEEP_RESULTS := $(foreach seed,$(SWEEP_SEEDS),\
                 $(foreach module,$(SWEEP_MODULES),$(SWEEP_BUILD)/seed$(seed)/$(module)/results.xml))

sweep_filter = $(word 2,$(subst :, ,$(filter $(1):%,$(SWEEP_TESTS))))

define sweep_rules
$(SWEEP_BUILD)/seed$(1)/%/results.xml: SIM_SEED = $(1)
$(SWEEP_BUILD)/seed$(1)/%/results.xml: FORCE
	@rm -f $$@ $$(@D)/exit_status
	@$$(call need_tools,$$(SIM_TOOL))
	RDQ_RANDOM_OPS=$(SWEEP_RANDOM_OPS) COCOTB_TEST_FILTER='$$(call sweep_filter,$$*)' \
	    $$(SIM_RUN) $$(@D) $(TOP) $$* dv/tb -I$(INCLUDE) -f $(TOP_LIST) -f $(CHK_LIST)
endef
$(foreach seed,$(SWEEP_SEEDS),$(eval $(call sweep_rules,$(seed))))

sweep:
	@$(if $(SWEEP_SEEDS),,echo "SWEEP_SEEDS is empty"; exit 1)
	@status=0; \
	$(MAKE) --no-print-directory -k $(PARALLEL) $(SWEEP_RESULTS) || status=1; \
	$(PYTHON) dv/sweep_summary.py --build $(SWEEP_BUILD) --seeds $(SWEEP_SEEDS) \
	    --modules $(SWEEP_MODULES) || status=1; \
	exit $$status

# ----------------------------------------------------------------------------
# Elaboration check
# ----------------------------------------------------------------------------
elab:
	@$(call need_tools,$(ELAB_TOOL))
	@$(call need_file,$(TOP_LIST))
	mkdir -p $(BUILD)/elab
	$(ELAB_CMD) 2>&1 | tee $(BUILD)/elab/elab.log
	@! grep -q -E '$(ELAB_ERROR)' $(BUILD)/elab/elab.log

# ----------------------------------------------------------------------------
# Mutants
# ----------------------------------------------------------------------------
# Units whose own tests pass run their rows of dv/mutants/mutants.tsv, each
# applied to a copy of the tree. Every row is a job of its own, and the
# summary fails on any row without a kill or a waiver.
MUTANT_UNITS    ?= iss rf unp aln add rnd pak bmul dmul ddiv bdiv xcv dfma dsqrt \
                   iss_err rf_err res add_res bmul_res xcv_res dmul_res div_res
MUTANT_TABLE    := dv/mutants/mutants.tsv
MUTANT_DIR      := $(BUILD)/mutants
MUTANT_TIMEOUT  ?= 1500
MUTANT_RUN       = $(PYTHON) dv/mutants/run.py --table $(MUTANT_TABLE) --work $(CURDIR)/$(MUTANT_DIR)
MUTANT_VERDICTS  = $(foreach id,$(shell $(MUTANT_RUN) list --units $(MUTANT_UNITS) --first $(LONG_RUNS)),\
                   $(MUTANT_DIR)/$(id).verdict)

$(MUTANT_DIR)/%.verdict: FORCE
	$(MUTANT_RUN) run --timeout $(MUTANT_TIMEOUT) $*

mutants:
	@$(call need_tools,slang)
	@$(call need_file,$(MUTANT_TABLE))
	@$(MUTANT_RUN) list --units $(MUTANT_UNITS) --first $(LONG_RUNS) >/dev/null
	@status=0; \
	$(MAKE) --no-print-directory -k $(PARALLEL) $(MUTANT_VERDICTS) || status=1; \
	$(MUTANT_RUN) summary --units $(MUTANT_UNITS) || status=1; \
	exit $$status

# ----------------------------------------------------------------------------
# Housekeeping
# ----------------------------------------------------------------------------
RTL_FILES := $(wildcard rtl/*.v)

format:
	@$(call need_tools,verible-verilog-format)
	@$(if $(RTL_FILES),,echo "no RTL file in rtl/"; exit 1)
	verible-verilog-format --inplace $(RTL_FILES)

clean:
	rm -rf $(BUILD)
	find dv -name __pycache__ -prune -exec rm -rf {} +

FORCE:
