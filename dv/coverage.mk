# ============================================================================
# coverage.mk : line and branch coverage of the RTL under Verilator
# ============================================================================
# Included by the top-level Makefile after its design settings and unit rules.

# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------
COV_BUILD    ?= $(or $(BUILD),build)/cov
COV_REPORT   ?= $(or $(BUILD),build)/coverage
COV_SEED     ?= 1
COV_TIMEOUT  ?= 1800
COV_PYTHON   ?= $(or $(PYTHON),python3)
COV_CHECK    ?= $(COV_PYTHON) dv/check_results.py
COV_TOP      ?= $(or $(TOP),rdq_top)
COV_TOP_LIST ?= $(or $(TOP_LIST),rtl/rdq_top.f)
COV_CHK_LIST ?= $(or $(CHK_LIST),rtl/rdq_chk.f)
COV_INCLUDE  ?= $(or $(INCLUDE),rtl/include)
COV_TOGGLE   ?= 0
COV_UNITS    ?= 0
COV_PARALLEL ?= $(if $(filter -j%,$(MAKEFLAGS)),,-j$(or $(JOBS),2))

# Public nets
# Only the nets that the testbench reaches are public (dv/coverage_top.vlt),
# so Verilator optimizes the rest. The top then builds in about a fifth and
# runs in about a third of the CPU time that cocotb's runner default, every
# net public, takes. COV_PUBLIC=--public-flat-rw gives that default back.
COV_PUBLIC   ?= dv/coverage_top.vlt

# Injection targets
# The fault tests deposit into and force internal flops and nets, so their
# build also makes those public (dv/coverage_fault.vlt) and defines
# RDQ_FAULT_RUN, which turns off the checkers' datapath assertions that an
# injected fault fires. The other tests keep the build without either.
COV_FAULT_PUBLIC ?= dv/coverage_fault.vlt

# C++ compile
# The model is compiled with -O1 rather than Verilator's -Os. The top then
# compiles in about a quarter less CPU time and runs about a tenth slower,
# which still saves CPU time over the build and the top-level runs.
COV_CXX_OPT  ?= OPT_FAST=-O1

# Unknown values start random, as the four-state runs start from X.
COV_FLAGS    := --coverage-line --assert --x-assign unique --x-initial unique \
                -I$(COV_INCLUDE) dv/coverage.vlt
# Only the top-level build collects the cover points of the bound checkers.
# Toggles have no target and lengthen the top's build, so they are collected
# only by coverage-toggle, in a build of its own.
COV_TOP_FLAGS := $(COV_FLAGS) --coverage-user $(if $(filter 0,$(COV_TOGGLE)),,--coverage-toggle) \
                 $(COV_PUBLIC)
COV_FAULT_FLAGS := $(COV_TOP_FLAGS) $(COV_FAULT_PUBLIC) +define+RDQ_FAULT_RUN
COV_UNIT_FLAGS := $(COV_FLAGS) --public-flat-rw
COV_MAKEFILE := $(firstword $(MAKEFILE_LIST))
COV_RUN      := timeout --kill-after=30 $(COV_TIMEOUT) $(COV_PYTHON) dv/cov_run.py

cov_rtl_of   = $(filter-out +% -%,$(shell grep -v '^//' $(1)))
# Source words with the files of their -f lists, as build prerequisites
cov_srcs_of  = $(foreach word,$(filter-out -f,$(1)),$(word) \
               $(if $(filter %.f,$(word)),$(call cov_rtl_of,$(word))))
COV_TOP_SRCS := $(call cov_rtl_of,$(COV_TOP_LIST)) $(call cov_rtl_of,$(COV_CHK_LIST)) \
                $(wildcard $(COV_INCLUDE)/*.vh)
COV_DEPS     := dv/coverage.mk dv/coverage.vlt dv/coverage_top.vlt dv/cov_run.py
COV_FAULT_DEPS := $(COV_DEPS) $(filter %.vlt,$(COV_FAULT_PUBLIC))
COV_EXCLUSIONS := dv/cover_exclusions.txt

# ----------------------------------------------------------------------------
# Top-level builds and tests
# ----------------------------------------------------------------------------
# The fault tests run on a build of their own, and their coverage is merged
# with that of the other tests into the top-level figure.
COV_ALL_TESTS     := $(patsubst dv/tb/%.py,%,$(wildcard dv/tb/test_*.py))
COV_FAULT_TESTS   := $(filter $(FAULT_TESTS),$(COV_ALL_TESTS))
COV_TOP_TESTS     := $(filter-out $(COV_FAULT_TESTS),$(COV_ALL_TESTS))
COV_TOP_RESULTS   := $(foreach test,$(COV_TOP_TESTS),$(COV_BUILD)/top/$(test)/results.xml)
COV_FAULT_RESULTS := $(foreach test,$(COV_FAULT_TESTS),$(COV_BUILD)/fault/$(test)/results.xml)

$(COV_BUILD)/top/obj/build.done: $(COV_TOP_LIST) $(COV_CHK_LIST) $(COV_TOP_SRCS) $(COV_DEPS)
	@rm -f $@
	mkdir -p $(@D)
	$(COV_PYTHON) dv/cov_run.py build --toplevel $(COV_TOP) --build-dir $(@D) \
	    $(foreach setting,$(COV_CXX_OPT),--make $(setting)) -- \
	    $(COV_TOP_FLAGS) -f $(COV_TOP_LIST) -f $(COV_CHK_LIST) \
	    || { tail -n 25 $(@D)/build.log; exit 1; }
	touch $@

$(COV_BUILD)/top/%/results.xml: $(COV_BUILD)/top/obj/build.done FORCE
	$(COV_RUN) test --toplevel $(COV_TOP) --build-dir $(COV_BUILD)/top/obj \
	    --run-dir $(@D) --test-dir dv/tb --module $* --seed $(COV_SEED)

$(COV_BUILD)/fault/obj/build.done: $(COV_TOP_LIST) $(COV_CHK_LIST) $(COV_TOP_SRCS) $(COV_FAULT_DEPS)
	@rm -f $@
	mkdir -p $(@D)
	$(COV_PYTHON) dv/cov_run.py build --toplevel $(COV_TOP) --build-dir $(@D) \
	    $(foreach setting,$(COV_CXX_OPT),--make $(setting)) -- \
	    $(COV_FAULT_FLAGS) -f $(COV_TOP_LIST) -f $(COV_CHK_LIST) \
	    || { tail -n 25 $(@D)/build.log; exit 1; }
	touch $@

$(COV_BUILD)/fault/%/results.xml: $(COV_BUILD)/fault/obj/build.done FORCE
	$(COV_RUN) test --toplevel $(COV_TOP) --build-dir $(COV_BUILD)/fault/obj \
	    --run-dir $(@D) --test-dir dv/tb --module $* --seed $(COV_SEED)

# ----------------------------------------------------------------------------
# Unit builds and tests
# ----------------------------------------------------------------------------
# A unit whose top is the design top with the shipped and checker lists runs
# on the top-level build.
cov_same_top = $(and $(filter $(COV_TOP),$($(1)_TOP)),\
               $(filter -f $(COV_TOP_LIST) -f $(COV_CHK_LIST),$($(1)_SRCS)),\
               $(if $(filter-out -f $(COV_TOP_LIST) -f $(COV_CHK_LIST),$($(1)_SRCS)),,yes))

define cov_unit_rules
cov_$(1)_obj     := $$(if $$(call cov_same_top,$(1)),$(COV_BUILD)/top/obj,$(COV_BUILD)/units/$(1)/obj)
cov_$(1)_results := $$(foreach test,$$(notdir $$($(1)_RESULTS:/results.xml=)),\
                    $(COV_BUILD)/units/$(1)/$$(test)/results.xml)

$(COV_BUILD)/units/$(1)/obj/build.done: $$(call cov_srcs_of,$$($(1)_SRCS)) \
        $$(wildcard $(COV_INCLUDE)/*.vh) $(COV_DEPS)
	@rm -f $$@
	mkdir -p $$(@D)
	$(COV_PYTHON) dv/cov_run.py build --toplevel $$($(1)_TOP) --build-dir $$(@D) \
	    $(foreach setting,$(COV_CXX_OPT),--make $(setting)) -- \
	    $(COV_UNIT_FLAGS) $$($(1)_SRCS) || { tail -n 25 $$(@D)/build.log; exit 1; }
	touch $$@

$(COV_BUILD)/units/$(1)/%/results.xml: $$(cov_$(1)_obj)/build.done FORCE
	$(COV_RUN) test --toplevel $$($(1)_TOP) --build-dir $$(cov_$(1)_obj) \
	    --run-dir $$(@D) --test-dir dv/units/$(1) --module $$* --seed $(COV_SEED)
endef
$(foreach unit,$(UNITS),$(eval $(call cov_unit_rules,$(unit))))

# The top-level runs alone reach the line and branch target, and only they
# count cover points, so the unit benches run under Verilator only with
# COV_UNITS=1 (coverage-units). They still run in the simulator in make test.
COV_UNIT_RESULTS := $(foreach unit,$(UNITS),$(cov_$(unit)_results))
COV_RESULTS      := $(COV_TOP_RESULTS) $(COV_FAULT_RESULTS) \
                    $(if $(filter 0,$(COV_UNITS)),,$(COV_UNIT_RESULTS))

# The top-level builds, the longest, start first, and the runs follow longest
# first where the including Makefile gives an order.
COV_ORDER         = $(COV_BUILD)/top/obj/build.done $(COV_BUILD)/fault/obj/build.done \
                    $(if $(value long_first),$(call long_first,$(COV_RESULTS)),$(COV_RESULTS))

# ----------------------------------------------------------------------------
# Coverage target
# ----------------------------------------------------------------------------
# Every run and every test must pass and leave its coverage file. The report
# is still written from the files that exist, so a failed run can be looked
# at, and the target then fails.
.PHONY: coverage coverage-toggle coverage-units

coverage:
	@$(call need_tools,verilator verilator_coverage)
	@$(call need_file,$(COV_EXCLUSIONS))
	@$(if $(COV_TOP_TESTS),,echo "no top-level test module (dv/tb/test_*.py) found"; exit 1)
	@start=$$(date +%s); status=0; \
	$(MAKE) -f $(COV_MAKEFILE) --no-print-directory -k $(COV_PARALLEL) $(COV_ORDER) \
	    || status=1; \
	$(COV_CHECK) $(COV_RESULTS) || status=1; \
	rm -rf $(COV_REPORT); mkdir -p $(COV_REPORT); \
	top_dat=""; all_dat=""; \
	for results in $(COV_RESULTS); do \
	    dat=$$(dirname $$results)/coverage.dat; \
	    if [ ! -s $$dat ]; then echo "$$dat is missing"; status=1; continue; fi; \
	    all_dat="$$all_dat $$dat"; \
	    case $$results in $(COV_BUILD)/top/*|$(COV_BUILD)/fault/*) top_dat="$$top_dat $$dat";; esac; \
	done; \
	if [ -n "$$top_dat" ] && [ -n "$$all_dat" ]; then \
	    verilator_coverage --write $(COV_REPORT)/top.dat $$top_dat && \
	    $(if $(filter 0,$(COV_UNITS)),,verilator_coverage --write $(COV_REPORT)/all.dat $$all_dat &&) \
	    verilator_coverage --annotate $(COV_REPORT)/annotated --annotate-all --annotate-min 1 \
	        $(COV_REPORT)/$(if $(filter 0,$(COV_UNITS)),top,all).dat > $(COV_REPORT)/annotate.log && \
	    $(COV_PYTHON) dv/cov_summary.py --rtl-list $(COV_TOP_LIST) --out $(COV_REPORT) \
	        --points $(COV_REPORT)/top.dat --exclusions $(COV_EXCLUSIONS) \
	        $(if $(filter 0,$(COV_TOGGLE)),,--toggles) \
	        top=$(COV_REPORT)/top.dat \
	        $(if $(filter 0,$(COV_UNITS)),,all=$(COV_REPORT)/all.dat) || status=1; \
	else \
	    echo "no coverage file to merge"; status=1; \
	fi; \
	echo "coverage: $$(( $$(date +%s) - start )) s, report in $(COV_REPORT)"; \
	exit $$status

# ----------------------------------------------------------------------------
# Toggle coverage
# ----------------------------------------------------------------------------
# The same runs on a top build with toggle points, reported per file in
# toggles.txt. This target is not part of CI. Every net stays public there,
# so that the toggle points are those of the nets as written.
coverage-toggle:
	@$(MAKE) -f $(COV_MAKEFILE) --no-print-directory coverage COV_TOGGLE=1 \
	    COV_PUBLIC=--public-flat-rw \
	    COV_BUILD=$(COV_BUILD)_toggle COV_REPORT=$(COV_REPORT)_toggle

# ----------------------------------------------------------------------------
# Unit benches
# ----------------------------------------------------------------------------
# The coverage runs with the unit benches added, reported as the top-level
# figure and the figure of all runs. This target is not part of CI.
coverage-units:
	@$(MAKE) -f $(COV_MAKEFILE) --no-print-directory coverage COV_UNITS=1 \
	    COV_REPORT=$(COV_REPORT)_units
