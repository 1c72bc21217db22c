# ============================================================================
# faults.mk : random single-bit fault campaign, outside CI
# ============================================================================

FAULT_DIR             := $(BUILD)/faults
FAULT_REPLAY_DIR      := $(FAULT_DIR)/replay
FAULT_COVERED         := dv/faults/covered.txt
FAULT_JOBS            ?= 8
FAULT_COVERED_FLIPS   ?= 2000
FAULT_UNCOVERED_FLIPS ?= 500
FAULT_SEED            ?= 1
FAULT_TIMEOUT         ?= 3000
FAULT_FROM            ?= $(FAULT_DIR)
FAULT_PICK            ?=
FAULT_RUNS            := $(foreach job,$(shell seq 0 $$(($(FAULT_JOBS) - 1))),$(FAULT_DIR)/run$(job)/flips.jsonl)

.PHONY: faults faults-plan faults-replay

# ----------------------------------------------------------------------------
# Flop list and plan
# ----------------------------------------------------------------------------
# The flop list is elaborated from the RTL each time, so new flops and
# renames reach the campaign without an edit.
$(FAULT_DIR)/flops.txt: FORCE
	@mkdir -p $(@D)
	$(PYTHON) dv/faults/flops.py --list $(TOP_LIST) --include $(INCLUDE) --work $(@D) -o $@

faults-plan: $(FAULT_DIR)/flops.txt
	rm -rf $(FAULT_DIR)/plan $(FAULT_DIR)/run*
	$(PYTHON) dv/faults/campaign.py plan --flops $< --covered $(FAULT_COVERED) \
	    --covered-flips $(FAULT_COVERED_FLIPS) --uncovered-flips $(FAULT_UNCOVERED_FLIPS) \
	    --jobs $(FAULT_JOBS) --seed $(FAULT_SEED) --out $(FAULT_DIR)/plan

# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------
# Every job is one simulation of its share of a plan, which lies in the plan
# folder beside the job's run folder. Flops start from random two-state
# values, so no datapath flop holds X when it is flipped. A flip in control
# state can fire a protocol assertion and end the whole job, so the
# campaign leaves the bound checkers out and judges every run by the model
# alone.
define fault_job
	@$(call need_tools,$(SIM_TOOL))
	@$(call need_file,$(dir $(@D))plan/job$*.json)
	RDQ_FAULT_PLAN=$(CURDIR)/$(dir $(@D))plan/job$*.json RDQ_FAULT_RESULTS=$(CURDIR)/$@ \
	    PYTHONPATH=$(CURDIR)/dv/tb \
	    $(SIM_RUN) $(@D) $(TOP) test_fault_campaign dv/faults $(call sim_define,RDQ_FAULT_RUN) \
	    $(SIM_RANDOM_STATE) -I$(INCLUDE) -f $(TOP_LIST)
endef

$(FAULT_DIR)/run%/flips.jsonl: SIM_TIMEOUT = $(FAULT_TIMEOUT)
$(FAULT_DIR)/run%/flips.jsonl: FORCE
	$(fault_job)

$(FAULT_REPLAY_DIR)/run%/flips.jsonl: SIM_TIMEOUT = $(FAULT_TIMEOUT)
$(FAULT_REPLAY_DIR)/run%/flips.jsonl: FORCE
	$(fault_job)

faults:
	@$(MAKE) --no-print-directory faults-plan
	@status=0; \
	$(MAKE) --no-print-directory -k -j$(FAULT_JOBS) $(FAULT_RUNS) || status=1; \
	$(PYTHON) dv/faults/campaign.py summary --plan $(FAULT_DIR)/plan --results $(FAULT_DIR) \
	    --output $(FAULT_DIR)/summary.txt || status=1; \
	exit $$status

# ----------------------------------------------------------------------------
# Replay
# ----------------------------------------------------------------------------
# Runs chosen flips of an earlier plan again, each from its own seed, for
# example FAULT_PICK="--ids 547 1272" or FAULT_PICK="--unit lq --outcome
# masked". FAULT_FROM names the folder of that plan and its results.
faults-replay:
	rm -rf $(FAULT_REPLAY_DIR)
	$(PYTHON) dv/faults/campaign.py pick --plan $(FAULT_FROM)/plan --results $(FAULT_FROM) \
	    --jobs $(FAULT_JOBS) --out $(FAULT_REPLAY_DIR)/plan $(FAULT_PICK)
	@status=0; \
	runs=$$(for plan in $(FAULT_REPLAY_DIR)/plan/job*.json; do \
	    job=$${plan##*/job}; echo $(FAULT_REPLAY_DIR)/run$${job%.json}/flips.jsonl; done); \
	$(MAKE) --no-print-directory -k -j$(FAULT_JOBS) $$runs || status=1; \
	$(PYTHON) dv/faults/campaign.py summary --plan $(FAULT_REPLAY_DIR)/plan \
	    --results $(FAULT_REPLAY_DIR) --output $(FAULT_REPLAY_DIR)/summary.txt || status=1; \
	exit $$status
