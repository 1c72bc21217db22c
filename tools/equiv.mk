# ============================================================================
# equiv.mk : eqcheck of the routed unit netlists against the RTL
# ============================================================================

# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------
# One check per layout run. A unit that is laid out as its parts
# (PNR_PARTS_<unit> in pnr.mk) is checked as those parts, each against the
# unit's list, and UNIT=<unit> checks them all. The run of such a whole unit
# is checked only when named in EQ_RUNS.
eq_runs_of     = $(foreach unit,$(1),$(or $(PNR_PARTS_$(unit)),$(unit)))
EQ_RUNS        = $(call eq_runs_of,$(or $(UNIT),$(PNR_UNITS)))

# In the paths below % stands for the run. The hints are the inner stages of
# the synthesis that fed the router, else those of synth-unit run with
# SYNTH_STAGES=1 on the same RTL. eqcheck believes nothing in them, so hints
# of another run only guide the search. Without either the check runs
# unguided, and a large unit may end undecided.
PNR_DIR       ?= $(or $(BUILD),build)/pnr
PNR_NETLIST   ?= $(PNR_DIR)/%/%_route.v
PNR_HINTS     ?= $(PNR_DIR)/%/synth/stages
EQ_OWN_HINTS  ?= $(SYNTH_DIR)/%/stages
EQ_LIST       ?= rtl/%.f

EQ_TOOL       := eqcheck
EQ_SCRIPT     := tools/equiv_unit.sh
EQ_DIR         = $(or $(BUILD),build)/equiv
EQ_LIBS       ?= $(SYNTH_LIBS)
EQ_CLOCKS     ?= clk
EQ_WALL_S     ?= 1800
EQ_THREADS    ?= 2
EQ_JOBS       ?= 2

EQ_RESULTS     = $(foreach run,$(EQ_RUNS),$(EQ_DIR)/$(run)/result.txt)

eq_path        = $(subst %,$(2),$(1))
eq_list        = $(call eq_path,$(EQ_LIST),$(or $(call pnr_owner,$(1)),$(1)))
eq_hints       = $(or $(firstword $(patsubst %/hints.lec,%,$(wildcard \
                 $(call eq_path,$(PNR_HINTS),$(1))/hints.lec \
                 $(call eq_path,$(EQ_OWN_HINTS),$(1))/hints.lec))),-)

# ----------------------------------------------------------------------------
# Targets
# ----------------------------------------------------------------------------
.PHONY: pnr-equiv

$(EQ_DIR)/%/result.txt: FORCE
	@rm -rf $(@D)
	@EQ_WALL_S=$(EQ_WALL_S) EQ_THREADS=$(EQ_THREADS) EQ_CLOCKS="$(EQ_CLOCKS)" bash $(EQ_SCRIPT) $* \
	    $(call eq_path,$(PNR_NETLIST),$*) $(call eq_list,$*) $(EQ_DIR)/$* \
	    $(call eq_hints,$*) $(EQ_LIBS)

# Every run is checked, then the summary lists one line each. A run without
# a result line counts as not proved. Every job takes the unknowns of the
# reference as free, and a run whose RTL has an x source ends as x source.
pnr-equiv:
	@$(if $(EQ_RUNS),,echo "no unit to check"; exit 1)
	@mkdir -p $(EQ_DIR)
	@status=0; \
	$(MAKE) --no-print-directory -k -j$(EQ_JOBS) $(EQ_RESULTS) >$(EQ_DIR)/make.log 2>&1 || status=1; \
	proved=0; \
	echo "Equivalence of $(call eq_path,$(PNR_NETLIST),<run>) to $(call eq_path,$(EQ_LIST),<run>)"; \
	for unit in $(EQ_RUNS); do \
	    result=$(EQ_DIR)/$$unit/result.txt; \
	    if [ -s $$result ]; then cat $$result; else \
	        printf '%-14s %-16s %s\n' $$unit "not run" "no result line"; status=1; continue; fi; \
	    if grep -q -E "^$$unit +proved " $$result; then proved=$$((proved + 1)); else status=1; fi; \
	done; \
	echo "EQUIVALENCE $$proved proved of $(words $(EQ_RUNS))"; \
	exit $$status
