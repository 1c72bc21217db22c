# ============================================================================
# pnr.mk : gatesyn and laypnr place and route, unit by unit
# ============================================================================

# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------
# A unit that passes 40,000 cells is placed and routed as its parts, each
# listed by module name, and a run of the whole unit checks the logic
# between them. UNIT=<unit> runs the parts and that check. Every other
# unit is one run.
PNR_UNITS          := rdq_iss rdq_rf rdq_unp rdq_aln rdq_add rdq_rnd rdq_pak \
                      rdq_bmul rdq_dmul rdq_div
PNR_PARTS_rdq_iss  := rdq_iss_cb rdq_iss_rq rdq_iss_ctl rdq_iss_sb rdq_iss_iq \
                      rdq_iss_is rdq_iss_cm rdq_iss_slot rdq_iss_div rdq_iss_dec \
                      rdq_iss_cr
PNR_PARTS_rdq_bmul := rdq_bmul_arr rdq_bmul_fma rdq_bmul_cvt rdq_bmul_xcv
PNR_PARTS_rdq_dmul := rdq_dmul_fma rdq_dmul_mult rdq_dmul_sums rdq_dmul_win rdq_dmul_fold \
                      rdq_dmul_res
PNR_PARTS_rdq_div  := rdq_div_ec rdq_ddiv rdq_bdiv

PNR_SPLIT_UNITS := $(foreach unit,$(PNR_UNITS),$(if $(PNR_PARTS_$(unit)),$(unit)))

# The whole unit is the longest run of its group, so it starts first.
pnr_runs_of     = $(foreach unit,$(1),$(unit) $(PNR_PARTS_$(unit)))
PNR_RUNS        := $(call pnr_runs_of,$(or $(UNIT),$(PNR_UNITS)))

# Unit of a part, empty for a unit
pnr_owner = $(firstword $(foreach unit,$(PNR_SPLIT_UNITS),$(if $(filter $(1),$(PNR_PARTS_$(unit))),$(unit))))

# File list of a run: rtl/<unit>.f, that of its unit for a part.
# PNR_LIST_<run> overrides it, for example with a list in the build folder,
# and PNR_LIST_<unit> serves its parts as well.
pnr_list = $(or $(PNR_LIST_$(1)),$(PNR_LIST_$(call pnr_owner,$(1))),rtl/$(or $(call pnr_owner,$(1)),$(1)).f)

# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------
PNR_DIR        = $(or $(BUILD),build)/pnr
PNR_CONFIG    := syn/config.mk
PNR_SDC       := syn/rdq_unit.sdc
PNR_REPORT    := syn/pnr_report.py
PNR_BUDGETS   := syn/part_budgets.tcl
PNR_TOOL      := laypnr
PNR_CORES     ?= 2
PNR_JOBS      ?= 2
PNR_TIMEOUT   ?= 5400
PNR_PLATFORM  := asap7

# Results of the flow for run $(1)
pnr_work    = $(abspath $(PNR_DIR)/$(1))
pnr_results = $(call pnr_work,$(1))/results/$(PNR_PLATFORM)/$(1)/base
pnr_logs    = $(call pnr_work,$(1))/logs/$(PNR_PLATFORM)/$(1)/base

# ----------------------------------------------------------------------------
# Run
# ----------------------------------------------------------------------------
# Synthesis runs with the unit's own constraints. Its setup verdict is kept
# in synth/summary.txt but does not stop the layout, whose reports decide.
# Its inner stages are kept in synth/stages for the equivalence check.
# The flow gets the netlist ready made, and -o keeps its own synthesis
# from running. The floorplan hook tools/pnr_align.tcl has the virtual
# clock of the port budgets follow the latency of the unit's clock tree. Both netlists are copied beside the flow's folders as
# <run>_synth.v and <run>_route.v.
define pnr_run
	@command -v $(PNR_TOOL) >/dev/null || \
	    { echo "$(PNR_TOOL) is not installed, so place and route cannot run"; exit 1; }
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set, so place and route cannot run"; exit 1; }
	@test -f $(call pnr_list,$(1)) || \
	    { echo "$(call pnr_list,$(1)) is missing: give PNR_LIST_$(1)=FILE"; exit 1; }
	rm -rf $(PNR_DIR)/$(1)
	mkdir -p $(PNR_DIR)/$(1)
	date +%s > $(PNR_DIR)/$(1)/start_time
	status=0; \
	DESIGN_NAME=$(1) timeout $(SYNTH_TIMEOUT) $(SYNTH_TOOL) $(SYNTH_SCRIPT) \
	    -top $(1) -out $(PNR_DIR)/$(1)/synth -sdc $(PNR_SDC) \
	    -libs "$(SYNTH_LIBS)" -lefs "$(SYNTH_LEFS)" -wire_rc $(SYNTH_WIRE_RC) \
	    -dont_use "$(SYNTH_DONT_USE)" -tie_high "$(SYNTH_TIE_HIGH)" -tie_low "$(SYNTH_TIE_LOW)" \
	    -threads $(PNR_CORES) -effort $(SYNTH_EFFORT) -goal $(SYNTH_GOAL) \
	    -stages $(PNR_DIR)/$(1)/synth/stages \
	    -f $(call pnr_list,$(1)) > $(PNR_DIR)/$(1)/synth.log 2>&1 || status=$$?; \
	if [ $$status -eq 124 ]; then \
	    echo "synthesis of $(1) timed out after $(SYNTH_TIMEOUT) s" | tee $(PNR_DIR)/$(1)/stopped; exit 1; \
	fi; \
	if [ ! -s $(PNR_DIR)/$(1)/synth/$(1).v ] || [ ! -s $(PNR_DIR)/$(1)/synth/summary.txt ]; then \
	    echo "synthesis of $(1) gave no netlist, see $(PNR_DIR)/$(1)/synth.log" | tee $(PNR_DIR)/$(1)/stopped; \
	    exit 1; \
	fi; \
	if [ $$status -ne 0 ]; then echo "synthesis of $(1) ended with $$status, layout goes on"; fi
	mkdir -p $(call pnr_results,$(1))
	cp -p $(PNR_DIR)/$(1)/synth/$(1).v $(call pnr_results,$(1))/1_2_yosys.v
	cp -p $(PNR_SDC) $(call pnr_results,$(1))/1_2_yosys.sdc
	cp -p $(PNR_DIR)/$(1)/synth/$(1).v $(PNR_DIR)/$(1)/$(1)_synth.v
	status=0; \
	MAKEFLAGS= timeout $(PNR_TIMEOUT) $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	    DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) UNIT=$(1) \
	    WORK_HOME=$(call pnr_work,$(1)) POST_FLOORPLAN_TCL=$(CURDIR)/tools/pnr_align.tcl \
	    OPENROAD_EXE=$$(command -v $(PNR_TOOL)) NUM_CORES=$(PNR_CORES) \
	    SYNTH_NETLIST_FILES=$(call pnr_results,$(1))/1_2_yosys.v \
	    -o $(call pnr_results,$(1))/1_2_yosys.v -o $(call pnr_results,$(1))/1_2_yosys.sdc \
	    $(call pnr_logs,$(1))/6_report.log $(call pnr_results,$(1))/6_final.v \
	    > $(PNR_DIR)/$(1)/flow.log 2>&1 || status=$$?; \
	if [ $$status -eq 124 ]; then \
	    echo "the flow timed out on $(1) after $(PNR_TIMEOUT) s" | tee $(PNR_DIR)/$(1)/stopped; exit 1; \
	elif [ $$status -ne 0 ]; then \
	    echo "the flow stopped on $(1) with $$status, see $(PNR_DIR)/$(1)/flow.log" \
	        | tee $(PNR_DIR)/$(1)/stopped; \
	    exit 1; \
	fi
	cp -p $(call pnr_results,$(1))/6_final.v $(PNR_DIR)/$(1)/$(1)_route.v
	echo $$(( $$(date +%s) - $$(cat $(PNR_DIR)/$(1)/start_time) )) > $(PNR_DIR)/$(1)/seconds
endef

# ----------------------------------------------------------------------------
# Targets
# ----------------------------------------------------------------------------
# A run that stops writes its reason to <run>/stopped and leaves no done
# marker, which the report counts as a failure, so the other runs go on and
# the report still covers every run.
PNR_DONE := $(foreach run,$(PNR_RUNS),$(PNR_DIR)/$(run)/done)

$(PNR_DIR)/%/done: FORCE
	@rm -f $@
	$(call pnr_run,$*)
	touch $@

.PHONY: pnr pnr-report

pnr:
	@status=0; \
	$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(PNR_DONE) || status=1; \
	$(PYTHON) $(PNR_REPORT) --build $(PNR_DIR) $(PNR_RUNS) || status=1; \
	exit $$status

pnr-report:
	$(PYTHON) $(PNR_REPORT) --build $(PNR_DIR) $(PNR_RUNS)

# ----------------------------------------------------------------------------
# Budgets of the parts
# ----------------------------------------------------------------------------
# gatesyn keeps the parts of the unit with the ports of their text, and
# OpenSTA measures the times at those ports with the budgets of the unit.
# The rows are written into syn/rdq_unit.sdc, one unit after the other
# because they share the file. UNIT picks the units, else all of them.
PNR_BUDGET_UNITS = $(if $(UNIT),$(filter $(PNR_SPLIT_UNITS),$(UNIT)),$(PNR_SPLIT_UNITS))

define pnr_budget_run
	@test -f $(call pnr_list,$(1)) || \
	    { echo "$(call pnr_list,$(1)) is missing: give PNR_LIST_$(1)=FILE"; exit 1; }
	rm -rf $(PNR_DIR)/$(1)_budgets
	mkdir -p $(PNR_DIR)/$(1)_budgets
	status=0; \
	DESIGN_NAME=$(1) timeout $(SYNTH_TIMEOUT) $(SYNTH_TOOL) $(SYNTH_SCRIPT) \
	    -top $(1) -out $(PNR_DIR)/$(1)_budgets -sdc $(PNR_SDC) \
	    -libs "$(SYNTH_LIBS)" -lefs "$(SYNTH_LEFS)" -wire_rc $(SYNTH_WIRE_RC) \
	    -dont_use "$(SYNTH_DONT_USE)" -tie_high "$(SYNTH_TIE_HIGH)" -tie_low "$(SYNTH_TIE_LOW)" \
	    -threads $(PNR_CORES) -effort $(SYNTH_EFFORT) -goal $(SYNTH_GOAL) \
	    -keep "$(PNR_PARTS_$(1))" -keep_mode -ports \
	    -f $(call pnr_list,$(1)) > $(PNR_DIR)/$(1)_budgets/synth.log 2>&1 || status=$$?; \
	test -s $(PNR_DIR)/$(1)_budgets/$(1).v || \
	    { echo "synthesis of $(1) gave no netlist, see $(PNR_DIR)/$(1)_budgets/synth.log"; exit 1; }; \
	if [ $$status -ne 0 ]; then echo "synthesis of $(1) ended with $$status, budgets are still measured"; fi
	UNIT=$(1) PARTS="$(PNR_PARTS_$(1))" LIBS="$(SYNTH_LIBS)" \
	    NETLIST=$(PNR_DIR)/$(1)_budgets/$(1).v SDC=$(PNR_SDC) \
	    sta -no_splash -exit $(PNR_BUDGETS) > $(PNR_DIR)/$(1)_budgets/budgets.log 2>&1 || \
	    { echo "the budget measure of $(1) failed, see $(PNR_DIR)/$(1)_budgets/budgets.log"; exit 1; }
	tail -1 $(PNR_DIR)/$(1)_budgets/budgets.log

endef

.PHONY: pnr-budgets

pnr-budgets:
	@command -v sta >/dev/null || { echo "sta is not installed, so the budgets cannot be measured"; exit 1; }
	@$(if $(PNR_BUDGET_UNITS),,echo "$(UNIT) is placed as one run and has no part budgets"; exit 1)
	$(foreach unit,$(PNR_BUDGET_UNITS),$(call pnr_budget_run,$(unit)))
