# Acceptance runs: one result file per run in build/accept/ns<NS>/, then a summary per target

ACCEPT_TABLE := dv/tests/cases/accept_runs.tsv
ACCEPT_DIR := $(BUILD)/accept/ns$(NS)
ACCEPT_BIN ?= $(TOP_BIN)
ACCEPT_TIMEOUT ?= 172800
ACCEPT_TARGETS := q acquire sweep slips los

# Runs of one target (ACCEPT_ONLY, all when empty) and one set (ci or full)
ACCEPT_SET ?= full
ACCEPT_ONLY ?=
ACCEPT_RUNS := $(shell awk -F' *[|] *' -v only="$(ACCEPT_ONLY)" -v set="$(ACCEPT_SET)" \
	'!/^\#/ && NF > 1 && (only == "" || $$2 == only) && (set == "full" || $$5 == set) {print $$1}' $(ACCEPT_TABLE))
ACCEPT_RESULTS := $(ACCEPT_RUNS:%=$(ACCEPT_DIR)/%.result)

# Bit-true chain model, run in each run folder after the double-precision one once it covers the chain
ACCEPT_CHAIN_MODEL ?=

accept_field = $$(awk -F' *[|] *' -v run=$* '$$1 == run {print $$$(1)}' $(CURDIR)/$(ACCEPT_TABLE))

.PHONY: accept accept-ci accept-summary accept-clean $(addprefix accept-,$(ACCEPT_TARGETS))

# Product size
accept:
	@$(MAKE) --no-print-directory NS=128 ACCEPT_SET=full accept-summary

$(addprefix accept-,$(ACCEPT_TARGETS)):
	@$(MAKE) --no-print-directory NS=128 ACCEPT_SET=full ACCEPT_ONLY=$(@:accept-%=%) accept-summary

# CI subset at NS = 8
accept-ci:
	@$(MAKE) --no-print-directory NS=8 ACCEPT_SET=ci accept-summary

# A run that dies leaves no result file and counts as failed, so the summary runs after the rest
accept-summary:
	-@$(MAKE) --no-print-directory -k $(ACCEPT_RESULTS)
	@mkdir -p $(ACCEPT_DIR)
	@$(PYTHON) dv/accept/judge.py summary --ns $(NS) $(ACCEPT_RESULTS) > $(ACCEPT_DIR)/summary$(ACCEPT_ONLY:%=_%).txt; \
		status=$$?; cat $(ACCEPT_DIR)/summary$(ACCEPT_ONLY:%=_%).txt; exit $$status

$(ACCEPT_DIR)/%.result: $(ACCEPT_BIN)
	@rm -rf $(ACCEPT_DIR)/$* && mkdir -p $(ACCEPT_DIR)/$*
	@case=$(CURDIR)/dv/tests/cases/$(call accept_field,3).json; seed=$(call accept_field,4); \
	cd $(ACCEPT_DIR)/$* && { \
		$(PYTHON) $(CURDIR)/dv/py/channel.py --case $$case --ns $(NS) --seed $$seed --out . $(call accept_field,6) && \
		if [ "$$($(case_field) $$case model False)" = True ]; then $(PYTHON) $(CURDIR)/dv/py/refchain.py .; fi && \
		$(if $(ACCEPT_CHAIN_MODEL),$(ACCEPT_CHAIN_MODEL) . &&) \
		/usr/bin/time -f "wall %e s" timeout $(ACCEPT_TIMEOUT) $(abspath $(ACCEPT_BIN)) +verilator+rand+reset+2 \
			+verilator+seed+$$seed +verilator+error+limit+50 +test=$$($(case_field) $$case bench none) +stim=. +seed=$$seed; \
	} > run.log 2>&1; echo "status $$?" > exit.txt
	@$(PYTHON) dv/accept/judge.py run $(ACCEPT_DIR)/$* $@ --name $* --target $(call accept_field,2) --ns $(NS)

# Results are kept until removed, so that an interrupted set resumes where it stopped
accept-clean:
	rm -rf $(BUILD)/accept
