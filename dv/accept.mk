# Acceptance runs: one result file per run in build/accept/ns<NS>/, then a summary per target

ACCEPT_TABLE := dv/tests/cases/accept_runs.tsv
ACCEPT_DIR := $(BUILD)/accept/ns$(NS)
ACCEPT_BIN ?= $(TOP_BIN)
ACCEPT_TIMEOUT ?= 172800
ACCEPT_ARGS ?=
ACCEPT_TARGETS := q acquire sweep slips los

# Runs of one target (ACCEPT_ONLY, all when empty) and one set (ci or full)
ACCEPT_SET ?= full
ACCEPT_ONLY ?=
ACCEPT_RUNS := $(shell awk -F' *[|] *' -v only="$(ACCEPT_ONLY)" -v set="$(ACCEPT_SET)" \
	'!/^\#/ && NF > 1 && (only == "" || $$2 == only) && (set == "full" || $$5 == set) {print $$1}' $(ACCEPT_TABLE))
ACCEPT_RESULTS := $(ACCEPT_RUNS:%=$(ACCEPT_DIR)/%.result)

# Symbol-by-symbol comparison of the design's beats with the bit-true model, run in the run folder.
# It writes bittrue.txt, and a run without it fails.
ACCEPT_BITTRUE := $(BUILD)/accept/bittrue
ACCEPT_CHAIN_MODEL ?= $(abspath $(ACCEPT_BITTRUE))

accept_field = $$(awk -F' *[|] *' -v run=$* '$$1 == run {print $$$(1)}' $(CURDIR)/$(ACCEPT_TABLE))

.PHONY: accept accept-ci accept-summary accept-prepare accept-front accept-clean bittrue-top $(addprefix accept-,$(ACCEPT_TARGETS))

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

# Every step of a run appends its name, exit status, wall time and peak memory to a steps file, and
# each runs whatever the steps before it gave, so that the judge sees every part that failed
accept_step = /usr/bin/time -a -o $(2) -f "$(1) %x %e %M"

# One thread per Python step, because runs already share the cores between them
ACCEPT_PYTHON := env OPENBLAS_NUM_THREADS=1 OMP_NUM_THREADS=1 $(PYTHON)
accept_case = $(CURDIR)/dv/tests/cases/$(call accept_field,3).json

# Stimulus and the double-precision model, kept when the design part is run again. The marker is
# left only when both succeeded.
.PRECIOUS: $(ACCEPT_DIR)/%/prepared
$(ACCEPT_DIR)/%/prepared: $(ACCEPT_TABLE) $(wildcard dv/tests/cases/accept_*.json dv/py/*.py)
	@rm -rf $(@D) && mkdir -p $(@D)
	@cd $(@D) && { \
		$(call accept_step,generator,prepare.steps) $(ACCEPT_PYTHON) $(CURDIR)/dv/py/channel.py --case $(accept_case) --ns $(NS) \
			--seed $(call accept_field,4) --out . $(call accept_field,6) && \
		$(call accept_step,model,prepare.steps) $(ACCEPT_PYTHON) $(CURDIR)/dv/py/refchain.py . && touch prepared; \
	} > prepare.log 2>&1; true

# The old result goes first, so that a judge that stops early leaves no result rather than a stale one
$(ACCEPT_DIR)/%.result: $(ACCEPT_DIR)/%/prepared $(ACCEPT_BIN) $(ACCEPT_BITTRUE)
	@rm -f $@ $@.tmp
	@cd $(ACCEPT_DIR)/$* && rm -f beats.bin accept.txt bittrue.txt && \
		{ cat prepare.steps > steps.txt 2>/dev/null || true > steps.txt; } && { \
		$(call accept_step,design,steps.txt) timeout $(ACCEPT_TIMEOUT) $(abspath $(ACCEPT_BIN)) +verilator+rand+reset+2 \
			+verilator+seed+$(call accept_field,4) +verilator+error+limit+50 \
			+test=$$($(case_field) $(accept_case) bench none) +stim=. +seed=$(call accept_field,4) $(ACCEPT_ARGS); \
		$(if $(ACCEPT_CHAIN_MODEL),$(call accept_step,bittrue,steps.txt) $(ACCEPT_CHAIN_MODEL) .,echo "bittrue none" >> steps.txt); \
	} > run.log 2>&1; true
	@$(PYTHON) dv/accept/judge.py run $(ACCEPT_DIR)/$* $@ --name $* --target $(call accept_field,2) --ns $(NS)

# Stimulus and model of the selected runs alone, which needs no testbench build
accept-prepare:
	-@$(MAKE) --no-print-directory -k $(ACCEPT_RUNS:%=$(ACCEPT_DIR)/%/prepared)

# The front of the bit-true model (tg_ingress to tg_tr) on one run folder, with the commands of a
# cold start and the register reset values: make accept-front RUN=<folder> [OFFSET_HZ=<removed offset>]
ACCEPT_FRONT := $(BUILD)/accept/front_model

$(ACCEPT_FRONT): dv/accept/front_model.cpp dv/accept/run_folder.h $(wildcard dv/model/*.h dv/model/*.cpp)
	@mkdir -p $(@D)
	$(CXX) -O2 -std=c++17 -Idv/model -Isw -o $@ $< $(wildcard dv/model/*.cpp)

accept-front: $(ACCEPT_FRONT)
	$(ACCEPT_FRONT) $(RUN) $(OFFSET_HZ)

# The whole block's bit-true model alone, outside CI: cold starts at NS = 128 with unit CD
# coefficients on the static channel, each run with its own seed and rotation (s<seed>_d<degrees>,
# up to 0.5 rad). Every run must reach TRACK within 60,000 cycles of ENABLE and keep it with
# mimo_lock high to the end: make link-model
LINK_MODEL := $(BUILD)/accept/link_model
LINK_NS ?= 128
LINK_DIR := $(BUILD)/link_ns$(LINK_NS)
LINK_RUNS ?= s1_d28.65 s2_d28.65 s3_d28.65 s4_d22.9 s5_d22.9 s6_d17.2 s7_d11.5 s8_d5.7 s9_d0 s10_d28.65 \
	s11_d25 s12_d20
LINK_RESULTS := $(LINK_RUNS:%=$(LINK_DIR)/%.result)

.PHONY: link-model

$(LINK_MODEL): dv/accept/link_model.cpp dv/accept/run_folder.h $(wildcard dv/model/*.h dv/model/*.cpp)
	@mkdir -p $(@D)
	$(CXX) -O2 -std=c++17 -Idv/model -Isw -o $@ $< $(wildcard dv/model/*.cpp)

$(LINK_DIR)/%.result: $(LINK_MODEL) dv/tests/cases/static_rotation.json $(wildcard dv/py/*.py)
	@rm -f $@ && rm -rf $(@D)/$* && mkdir -p $(@D)/$*
	@seed=$$(echo $* | sed 's/^s\([0-9]*\)_d.*/\1/'); degrees=$$(echo $* | sed 's/^s[0-9]*_d//'); \
		$(PYTHON) dv/py/channel.py --case dv/tests/cases/static_rotation.json --ns $(LINK_NS) --seed $$seed \
			--rotation-deg $$degrees --out $(@D)/$* > $(@D)/$*/generator.log 2>&1 && \
		$(LINK_MODEL) $(@D)/$* +unit_coef > $@.tmp 2>&1; mv $@.tmp $@

# A run that dies leaves no pass line and counts as failed
link-model:
	-@$(MAKE) --no-print-directory -k $(LINK_RESULTS)
	@failed=0; for run in $(LINK_RUNS); do \
		if grep -q "^link_model: pass" $(LINK_DIR)/$$run.result 2>/dev/null; then echo "pass $$run"; \
		else echo "FAIL $$run"; failed=1; fi; \
		grep -h "TRACK after\|in TRACK" $(LINK_DIR)/$$run.result 2>/dev/null | sed 's/^link_model: /  /'; \
	done; exit $$failed

# The whole block's bit-true model beside the design
$(ACCEPT_BITTRUE): dv/accept/bittrue.cpp dv/accept/run_folder.h $(wildcard dv/model/*.h dv/model/*.cpp)
	@mkdir -p $(@D)
	$(CXX) -O2 -std=c++17 -Idv/model -Isw -o $@ $< $(wildcard dv/model/*.cpp)

# One top-level test in a folder of its own with the internal dump, then the comparison. It fails
# when the test fails or any symbol differs, and compares in either case: make bittrue-top TEST=clean
BITTRUE_RUN := $(TOP_DIR)/bittrue_$(TEST)_s$(SEED)

bittrue-top: $(ACCEPT_BITTRUE) $(TOP_BIN)
	@rm -f $(BITTRUE_RUN)/bittrue.txt
	@$(MAKE) --no-print-directory top-test NS=$(NS) SEED=$(SEED) TEST=$(TEST) TOP_RUN=$(BITTRUE_RUN) ARGS=+dump; \
		test=$$?; $(ACCEPT_BITTRUE) $(BITTRUE_RUN); \
		awk '$$1 == "symbols" {symbols = $$2} $$1 == "mismatches" {wrong = $$2} \
			END {if (symbols > 0 && wrong == 0) exit 0; print "bit-true model and design differ"; exit 1}' \
			$(BITTRUE_RUN)/bittrue.txt && exit $$test

# Results are kept until removed, so that an interrupted set resumes where it stopped
accept-clean:
	rm -rf $(BUILD)/accept
