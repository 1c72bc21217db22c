# ============================================================================
# formal.mk : SymbiYosys proofs of the issue unit
# ============================================================================

BUILD          ?= build
FORMAL_DIR     := $(BUILD)/formal
FORMAL_TIMEOUT ?= 2700
FORMAL_TOOLS   := sby yosys yosys-smtbmc yices-smt2 bitwuzla
FORMAL_RUNS    := $(patsubst dv/formal/%.sby,%,$(wildcard dv/formal/*.sby))

.PHONY: formal

# ----------------------------------------------------------------------------
# Proofs
# ----------------------------------------------------------------------------
# Each run starts from an empty folder, so an old result is never read. Only
# the status PASS counts. FAIL, UNKNOWN, TIMEOUT, ERROR and a missing status
# all fail the target.
formal:
	@for tool in $(FORMAL_TOOLS); do command -v $$tool >/dev/null || \
	    { echo "$$tool is not installed, so the proofs cannot run"; exit 1; }; done
	@$(if $(FORMAL_RUNS),,echo "no proof (dv/formal/*.sby) found"; exit 1)
	@mkdir -p $(FORMAL_DIR)
	@status=0; \
	for run in $(FORMAL_RUNS); do \
	    rm -rf $(FORMAL_DIR)/$$run $(FORMAL_DIR)/$$run.log; \
	    echo "sby -f -d $(FORMAL_DIR)/$$run dv/formal/$$run.sby"; \
	    timeout $(FORMAL_TIMEOUT) sby -f -d $(FORMAL_DIR)/$$run dv/formal/$$run.sby \
	        > $(FORMAL_DIR)/$$run.log 2>&1 || true; \
	    result=$$(cut -d' ' -f1 $(FORMAL_DIR)/$$run/status 2>/dev/null || true); \
	    if [ "$$result" != PASS ]; then \
	        tail -n 20 $(FORMAL_DIR)/$$run.log; status=1; \
	    fi; \
	    echo "formal $$run: $${result:-no status}"; \
	done; \
	exit $$status
