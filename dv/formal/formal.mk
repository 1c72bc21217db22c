# ============================================================================
# formal.mk : SymbiYosys proofs of the issue unit
# ============================================================================

BUILD          ?= build
FORMAL_DIR     := $(BUILD)/formal
FORMAL_TIMEOUT ?= 2700
FORMAL_TOOLS   := sby yosys yosys-smtbmc yices-smt2 bitwuzla
FORMAL_FOUND   := $(patsubst dv/formal/%.sby,%,$(wildcard dv/formal/*.sby))

# Long proofs first
# The runs named here start ahead of the others, longest first, so that a
# run on few cores does not end on the report queue proof. A run missing
# from the list still runs, after those named.
FORMAL_LONG    := iss_rq iss_eng_rq iss_eng_sb iss_queue iss_sb iss_eng_cover iss_cover \
                  res_w342 res_w256
FORMAL_RUNS    := $(foreach run,$(FORMAL_LONG),$(filter $(run),$(FORMAL_FOUND))) \
                  $(filter-out $(FORMAL_LONG),$(FORMAL_FOUND))

FORMAL_RESULTS := $(foreach run,$(FORMAL_RUNS),$(FORMAL_DIR)/$(run).result)

.PHONY: formal

# ----------------------------------------------------------------------------
# Proofs
# ----------------------------------------------------------------------------
# Each run starts from an empty folder, so an old result is never read, and
# the runs are jobs of their own. Only the status PASS counts. FAIL, UNKNOWN,
# TIMEOUT, ERROR and a missing status all fail the target.
$(FORMAL_DIR)/%.result: FORCE
	@rm -rf $(FORMAL_DIR)/$* $(FORMAL_DIR)/$*.log $@
	@mkdir -p $(FORMAL_DIR)
	@echo "sby -f -d $(FORMAL_DIR)/$* dv/formal/$*.sby"
	@timeout $(FORMAL_TIMEOUT) sby -f -d $(FORMAL_DIR)/$* dv/formal/$*.sby \
	    > $(FORMAL_DIR)/$*.log 2>&1 || true
	@cut -d' ' -f1 $(FORMAL_DIR)/$*/status > $@ 2>/dev/null || true

formal:
	@for tool in $(FORMAL_TOOLS); do command -v $$tool >/dev/null || \
	    { echo "$$tool is not installed, so the proofs cannot run"; exit 1; }; done
	@$(if $(FORMAL_RUNS),,echo "no proof (dv/formal/*.sby) found"; exit 1)
	@status=0; \
	$(MAKE) --no-print-directory -k $(if $(filter -j%,$(MAKEFLAGS)),,-j$(or $(JOBS),2)) \
	    $(FORMAL_RESULTS) || status=1; \
	for run in $(FORMAL_RUNS); do \
	    result=$$(cat $(FORMAL_DIR)/$$run.result 2>/dev/null || true); \
	    if [ "$$result" != PASS ]; then \
	        tail -n 20 $(FORMAL_DIR)/$$run.log 2>/dev/null; status=1; \
	    fi; \
	    echo "formal $$run: $${result:-no status}"; \
	done; \
	exit $$status
