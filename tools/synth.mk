# ============================================================================
# synth.mk : gatesyn synthesis and timing, ASAP7 slow corner
# ============================================================================

# ----------------------------------------------------------------------------
# Platform
# ----------------------------------------------------------------------------
# The slow corner (WC) with RVT cells, as named by the flow's ASAP7 platform.
ASAP7_DIR      ?= $(FLOW_HOME)/platforms/asap7
SYNTH_LIB_DIR  := $(ASAP7_DIR)/lib/NLDM
SYNTH_LIBS     := $(SYNTH_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                  $(SYNTH_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                  $(SYNTH_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                  $(SYNTH_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                  $(SYNTH_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
SYNTH_LEFS     := $(ASAP7_DIR)/lef/asap7_tech_1x_201209.lef \
                  $(ASAP7_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef
SYNTH_WIRE_RC  := $(ASAP7_DIR)/setRC.tcl
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_TIE_HIGH := TIEHIx1_ASAP7_75t_R H
SYNTH_TIE_LOW  := TIELOx1_ASAP7_75t_R L

# ----------------------------------------------------------------------------
# Run settings
# ----------------------------------------------------------------------------
SYNTH_TOOL     := gatesyn
SYNTH_SCRIPT   := tools/synth.tcl
SYNTH_DIR      = $(or $(BUILD),build)/synth
SYNTH_INCLUDE  = $(or $(INCLUDE),rtl/include)
SYNTH_THREADS  ?= $(shell nproc 2>/dev/null || echo 2)
SYNTH_EFFORT   ?= medium
SYNTH_GOAL     ?= balanced
SYNTH_TIMEOUT  ?= 1800
SYNTH_KEEP     ?=
# Any value keeps the inner stages in stages/ of the run folder
SYNTH_STAGES   ?=

# Pipeline units whose inputs come from flops and whose outputs are flops
SYNTH_STAGE_UNITS := rdq_unp rdq_aln rdq_add rdq_rnd

# Constraints of a unit: SDC if given, then its own file, then the stage
# file for the units above, then the constraints of the whole block.
synth_sdc = $(or $(SDC),$(wildcard syn/$(1).sdc),$(if $(filter $(1),$(SYNTH_STAGE_UNITS)),syn/rdq_stage.sdc),syn/rdq_top.sdc)

# Sources of a unit: FILES if given, else those of its unit testbench
synth_files = $(or $(FILES),$($(patsubst rdq_%,%,$(1))_SRCS))

# ----------------------------------------------------------------------------
# Run
# ----------------------------------------------------------------------------
# $(1) top, $(2) constraints, $(3) source words. The script fails on a
# missing report or on negative slack by its estimate of the layout, and the
# timing report is checked here as well. The notes on the clock are added
# to the summary.
#
# The script's slack comes from report_estimate, which times each module
# built apart on its own. FLOW-040 also times the whole netlist with the
# estimate's wires, and can report a miss where report_estimate shows none
# (met with 5.6 ps by the script, missed by 108 ps by FLOW-040, on the full
# design at -effort high). Its verdict therefore fails the run as well, and a
# missing or unparsed FLOW-040 line fails it too.
define synth_run
	@command -v $(SYNTH_TOOL) >/dev/null || \
	    { echo "$(SYNTH_TOOL) is not installed, so synthesis cannot run"; exit 1; }
	@test -d $(SYNTH_LIB_DIR) || \
	    { echo "no ASAP7 libraries in $(SYNTH_LIB_DIR) (set ASAP7_DIR), so synthesis cannot run"; exit 1; }
	@test -f $(2) || { echo "constraints $(2) are missing, so synthesis cannot run"; exit 1; }
	mkdir -p $(SYNTH_DIR)/$(1)
	set -o pipefail; status=0; \
	timeout $(SYNTH_TIMEOUT) $(SYNTH_TOOL) $(SYNTH_SCRIPT) \
	    -top $(1) -out $(SYNTH_DIR)/$(1) -sdc $(2) \
	    -libs "$(SYNTH_LIBS)" -lefs "$(SYNTH_LEFS)" -wire_rc $(SYNTH_WIRE_RC) \
	    -dont_use "$(SYNTH_DONT_USE)" -tie_high "$(SYNTH_TIE_HIGH)" -tie_low "$(SYNTH_TIE_LOW)" \
	    -threads $(SYNTH_THREADS) -effort $(SYNTH_EFFORT) -goal $(SYNTH_GOAL) \
	    $(if $(SYNTH_KEEP),-keep "$(SYNTH_KEEP)") \
	    $(if $(SYNTH_STAGES),-stages $(SYNTH_DIR)/$(1)/stages) \
	    -I $(SYNTH_INCLUDE) $(3) \
	    2>&1 | tee $(SYNTH_DIR)/$(1)/synth.log || status=$$?; \
	if [ -f $(SYNTH_DIR)/$(1)/summary.txt ]; then \
	    grep -E '\[FLOW-04[0-2]\]' $(SYNTH_DIR)/$(1)/synth.log \
	        | sed 's/^/note                   /' >> $(SYNTH_DIR)/$(1)/summary.txt || true; \
	fi; \
	result=$$(grep -E '\[FLOW-040\]' $(SYNTH_DIR)/$(1)/synth.log | tail -n 1 || true); \
	if [ -z "$$result" ]; then \
	    whole=missing; echo "no FLOW-040 line in $(SYNTH_DIR)/$(1)/synth.log"; status=1; \
	elif echo "$$result" | grep -q ' is missed by '; then \
	    whole=violated; echo "FLOW-040 reports the clock missed, see FLOW-046 in $(SYNTH_DIR)/$(1)/synth.log"; status=1; \
	elif echo "$$result" | grep -q ' is met with '; then \
	    whole=met; \
	else \
	    whole=unparsed; echo "FLOW-040 line not understood: $$result"; status=1; \
	fi; \
	if [ -f $(SYNTH_DIR)/$(1)/summary.txt ]; then \
	    printf '%-22s %s\n' whole_setup $$whole >> $(SYNTH_DIR)/$(1)/summary.txt; \
	fi; \
	if ! grep -q '^Endpoint ' $(SYNTH_DIR)/$(1)/timing.rpt 2>/dev/null; then \
	    echo "no timed path in $(SYNTH_DIR)/$(1)/timing.rpt"; status=1; \
	fi; \
	exit $$status
endef

.PHONY: synth synth-unit

synth:
	@test -f $(or $(TOP_LIST),rtl/rdq_top.f) || { echo "rtl/rdq_top.f is missing"; exit 1; }
	$(call synth_run,rdq_top,$(call synth_sdc,rdq_top),-f $(or $(TOP_LIST),rtl/rdq_top.f))

synth-unit:
	@$(if $(UNIT),,echo "give UNIT=rdq_<unit> and FILES=\"...\""; exit 1)
	@$(if $(call synth_files,$(UNIT)),,echo "no source files for $(UNIT): give FILES=\"...\""; exit 1)
	$(call synth_run,$(UNIT),$(call synth_sdc,$(UNIT)),$(call synth_files,$(UNIT)))
