# Top-level tests: build tg_top with the testbench, generate a channel, run one test

TOP_DIR := $(BUILD)/top_ns$(NS)$(COV_SUFFIX)
TOP_BIN := $(TOP_DIR)/Vtg_top
TOP_CHECKER := $(if $(shell grep -s tg_top_checker $(SVA_F)),,dv/sva/tg_top_checker.sv)
TOP_TIMEOUT ?= 3600
TOP_MEMORY_KB ?= 10000000

# The model is translated first and compiled by its own make, so that the translator's memory
# is freed before the compilers start. At full size the design is built flat, in C++ units of a
# few megabytes, with the evaluation code at -O1 and the one-time set-up at -O0, which compiles
# several times faster. Verilator would otherwise group the 480 MB of C++ into one unit per job,
# and six such compilers held 13.6 GB. Hierarchical blocks are not used, because Verilator 5.052
# still inlined every unit into the top level and so built each unit twice.
TOP_JOBS ?= $(if $(filter 128,$(NS)),$(shell n=$(JOBS); echo $$((n < 6 ? n : 6))),$(JOBS))
TOP_SPLIT ?= $(if $(filter 128,$(NS)),--output-split 20000 --output-split-cfuncs 20000 --output-groups 96)
TOP_OPT ?= $(if $(filter 128,$(NS)),OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1)
TOP_VFLAGS := $(filter-out --build -j $(JOBS),$(if $(TOP_OPT),$(subst "-O1 ,",$(VFLAGS)),$(VFLAGS))) $(TOP_SPLIT)

# Tests that CI runs, at NS=8
TOP_TESTS := clean operating_pos operating_neg resets registers backpressure_in backpressure_out

# Each test runs its own case file, which may name the testbench test and ask for the model
case_field = $(PYTHON) -c 'import json, sys; print(json.load(open(sys.argv[1])).get(sys.argv[2], sys.argv[3]))'

TEST ?= clean
# Rows that run the same case with other testbench options name their own run folder
RUN_TAG ?=
TOP_RUN := $(TOP_DIR)/$(TEST)_s$(SEED)$(RUN_TAG)
TOP_CASE := dv/tests/cases/$(TEST).json

.PHONY: top-build top-test top-tests top-rate model-check model-check-ns128 full-top full-rate

$(TOP_BIN): $(wildcard rtl/*/*.v rtl/include/*.vh dv/sva/*.sv dv/sva/*.f dv/tb/*.sv dv/tb/*.cpp dv/tb/*.h sw/*.h $(COV_HOOK))
	@mkdir -p $(@D)
	@ulimit -S -v $(TOP_MEMORY_KB); /usr/bin/time -v -o $(@D).time sh -c '\
		$(VERILATOR) $(TOP_VFLAGS) -GNS=$(NS) -Mdir $(@D) --top-module tg_top -o Vtg_top \
			-f $(RTL_F) $(MACROS) $(if $(wildcard $(SVA_F)),-f $(SVA_F)) $(TOP_CHECKER) $(call cov_vflags,tg_top) \
			dv/tb/tg_top_dump.sv dv/tb/tb_top.cpp && \
		$(MAKE) -C $(@D) -f Vtg_top.mk -j $(TOP_JOBS) $(TOP_OPT) $(if $(COV_HOOK),OPT_SLOW=-O0)' > $(@D).log 2>&1 \
		|| { tail -40 $(@D).log; tail -20 $(@D).time; exit 1; }
	@echo "top-build NS=$(NS):"; grep -h "Elapsed\|Maximum resident" $(@D).time

top-build: $(TOP_BIN)

top-test: $(TOP_BIN)
	@mkdir -p $(TOP_RUN)
	$(PYTHON) dv/py/channel.py --case $(TOP_CASE) --ns $(NS) --seed $(SEED) --out $(TOP_RUN)
	@if [ "$$($(case_field) $(TOP_CASE) model False)" != True ]; then :; \
	elif [ "$$($(case_field) $(TOP_CASE) model_events True)" = True ]; then $(PYTHON) dv/py/refchain.py $(TOP_RUN); \
	else $(PYTHON) dv/py/channel.py --case $(TOP_CASE) --ns $(NS) --seed $(SEED) --out $(TOP_RUN)/model_record --no-events && \
		$(PYTHON) dv/py/refchain.py $(TOP_RUN)/model_record && cp $(TOP_RUN)/model_record/model.txt $(TOP_RUN)/model_record/model.json $(TOP_RUN)/; fi
	cd $(TOP_RUN) && $(COV_ENV) timeout $(TOP_TIMEOUT) $(CURDIR)/$(TOP_BIN) +verilator+rand+reset+2 +verilator+seed+$(SEED) +verilator+error+limit+50 \
		+test=$$($(case_field) $(CURDIR)/$(TOP_CASE) bench $(TEST)) +stim=. +seed=$(SEED) $(ARGS)

# Every CI test in turn, a failure does not stop the others
top-tests: $(TOP_BIN)
	@failed=0; for test in $(TOP_TESTS); do \
		$(MAKE) --no-print-directory top-test NS=$(NS) SEED=$(SEED) TEST=$$test > $(TOP_DIR)/$$test.log 2>&1 \
			&& echo "pass $$test" || { echo "FAIL $$test"; failed=1; }; \
	done; exit $$failed

# Simulation rate on the short smoke stimulus
top-rate: $(TOP_BIN)
	$(MAKE) --no-print-directory top-test NS=$(NS) SEED=$(SEED) TEST=smoke

# Full size, outside CI: the clean channel with 10,000 ps/nm of CD, and the simulation rate
full-top:
	$(MAKE) --no-print-directory top-test NS=128 TEST=clean_cd

full-rate:
	$(MAKE) --no-print-directory top-rate NS=128

# The double-precision model alone recovers the payload of the clean and operating channels
model-check:
	$(PYTHON) dv/py/channel.py --case dv/tests/cases/clean.json --ns 8 --seed $(SEED) --out $(BUILD)/top_ns8/model_clean_s$(SEED)
	$(PYTHON) dv/py/refchain.py $(BUILD)/top_ns8/model_clean_s$(SEED) --max-ber 1e-5
	$(PYTHON) dv/py/channel.py --case dv/tests/cases/operating_pos.json --ns 8 --seed $(SEED) --out $(BUILD)/top_ns8/model_operating_pos_s$(SEED)
	$(PYTHON) dv/py/refchain.py $(BUILD)/top_ns8/model_operating_pos_s$(SEED) --max-ber 1e-3
	$(MAKE) --no-print-directory model-check-ns128 SEED=$(SEED)

# Short records at full size, where the first normalization block of the timing loop is empty and
# the detector saturates until the next one (up to 0.8 GB). The 16QAM record needs the rotation
# term to pull the integrator back from that start.
model-check-ns128:
	$(PYTHON) dv/py/channel.py --case dv/tests/cases/clean.json --ns 128 --cycles 12000 --seed $(SEED) --out $(BUILD)/top_ns128/model_clean_short_s$(SEED)
	$(PYTHON) dv/py/refchain.py $(BUILD)/top_ns128/model_clean_short_s$(SEED) --max-ber 1e-5
	$(PYTHON) dv/py/channel.py --case dv/tests/cases/qam16_rot_003.json --ns 128 --cycles 6000 --seed $(SEED) --out $(BUILD)/top_ns128/model_qam16_rot_003_short_s$(SEED)
	$(PYTHON) dv/py/refchain.py $(BUILD)/top_ns128/model_qam16_rot_003_short_s$(SEED) --max-ber 1e-2
