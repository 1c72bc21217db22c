# ============================================================================
# equiv.mk : eqcheck of the routed unit netlists against the RTL
# ============================================================================

# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------
# In the three paths below % stands for the unit. Hints are the inner stages
# of the synthesis that fed the router; without them the check runs unguided.
PNR_UNITS     ?= rdq_iss rdq_rf rdq_unp rdq_aln rdq_add rdq_rnd rdq_pak rdq_bmul rdq_dmul rdq_div
PNR_DIR       ?= $(or $(BUILD),build)/pnr
PNR_NETLIST   ?= $(PNR_DIR)/%/6_final.v
PNR_HINTS     ?= $(PNR_DIR)/%/stages
EQ_LIST       ?= rtl/%.f

EQ_TOOL       := eqcheck
EQ_SCRIPT     := tools/equiv_unit.sh
EQ_DIR         = $(or $(BUILD),build)/equiv
EQ_LIBS       ?= $(SYNTH_LIBS)
EQ_CLOCKS     ?= clk
EQ_WALL_S     ?= 1800
EQ_THREADS    ?= 2
EQ_JOBS       ?= 2

EQ_UNITS       = $(or $(UNIT),$(PNR_UNITS))
EQ_RESULTS     = $(foreach unit,$(EQ_UNITS),$(EQ_DIR)/$(unit)/result.txt)

eq_path        = $(subst %,$(2),$(1))
eq_hints       = $(if $(wildcard $(call eq_path,$(PNR_HINTS),$(1))/hints.lec),$(call eq_path,$(PNR_HINTS),$(1)),-)

# ----------------------------------------------------------------------------
# Targets
# ----------------------------------------------------------------------------
.PHONY: pnr-equiv

$(EQ_DIR)/%/result.txt: FORCE
	@rm -rf $(@D)
	@EQ_WALL_S=$(EQ_WALL_S) EQ_THREADS=$(EQ_THREADS) EQ_CLOCKS="$(EQ_CLOCKS)" bash $(EQ_SCRIPT) $* \
	    $(call eq_path,$(PNR_NETLIST),$*) $(call eq_path,$(EQ_LIST),$*) $(EQ_DIR)/$* \
	    $(call eq_hints,$*) $(EQ_LIBS)

# Every unit runs, then the summary lists one line each. A unit without a
# result line counts as not proved.
pnr-equiv:
	@$(if $(EQ_UNITS),,echo "no unit to check"; exit 1)
	@mkdir -p $(EQ_DIR)
	@status=0; \
	$(MAKE) --no-print-directory -k -j$(EQ_JOBS) $(EQ_RESULTS) >$(EQ_DIR)/make.log 2>&1 || status=1; \
	proved=0; \
	echo "Equivalence of $(call eq_path,$(PNR_NETLIST),<unit>) to $(call eq_path,$(EQ_LIST),<unit>)"; \
	for unit in $(EQ_UNITS); do \
	    result=$(EQ_DIR)/$$unit/result.txt; \
	    if [ -s $$result ]; then cat $$result; else \
	        printf '%-10s %-16s %s\n' $$unit "not run" "no result line"; status=1; continue; fi; \
	    if grep -q -E "^$$unit +proved " $$result; then proved=$$((proved + 1)); else status=1; fi; \
	done; \
	echo "EQUIVALENCE $$proved proved of $(words $(EQ_UNITS))"; \
	exit $$status
