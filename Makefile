# Tongatapu-DSP build and test entry points

NS ?= 8
SEED ?= 1
JOBS ?= $(shell nproc)
BUILD := build
PYTHON ?= python3

RTL_F := rtl/tg_top.f
MACROS := dv/macros/fakeregfile_32x46.v dv/macros/fakeram7_256x32.v
SVA_F := dv/sva/sva.f

VERILATOR ?= verilator
VFLAGS := --cc --exe --build -j $(JOBS) --assert --timing \
	-Wno-fatal -Wno-lint -Wno-style \
	--x-assign unique --x-initial unique \
	-CFLAGS "-O1 -std=c++17 -I$(CURDIR)/dv/model -I$(CURDIR)/dv/tb -I$(CURDIR)/dv/mcheck -I$(CURDIR)/dv/units -I$(CURDIR)/sw" \
	$(EXTRA_VFLAGS)

UNITS := ingress cdc tr mimo srcmon foe cpr frm demap seq csr

# Compiler cache in the build folder. Every model compiles the same bit-true models and runtime,
# and a mutant differs from the tree in one module, so most objects come from the cache. The
# base folder makes the cached commands relative, so that a copy of the tree under build/ hits
# the same entries.
OBJCACHE ?= $(if $(shell command -v ccache),ccache)
export OBJCACHE
export CCACHE_DIR ?= $(CURDIR)/$(BUILD)/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_MAXSIZE ?= 10G

# Coverage. With COVERAGE=1 every model is built with line, branch and cover-point counters in a
# build folder of its own, and a run writes its counts to COV_FILE when the testbench calls
# final(). The regression sets both, so make coverage only merges and judges what it left.
# The counters are registered one instance at a time in the set-up code of a model, which at
# NS = 8 becomes a function of several megabytes in tg_top. It is split and compiled at -O0,
# because the compiler took over 20 minutes on each such function at -Os.
COVERAGE ?=
COV_FILE ?=
COV_SUFFIX := $(if $(filter 1,$(COVERAGE)),_cov)
COV_HOOK := $(if $(filter 1,$(COVERAGE)),dv/coverage/tg_coverage_write.sv)
cov_vflags = $(if $(COV_HOOK),--coverage-line --coverage-user --output-split-cfuncs 1000 \
	-MAKEFLAGS OPT_SLOW=-O0 -DTG_COVERAGE_TOP=$(1) $(COV_HOOK))
COV_ENV := $(if $(COV_FILE),TG_COVERAGE_FILE=$(COV_FILE))

.PHONY: all lint test coverage elab mutants clean $(addprefix unit-,$(UNITS))

all: lint test elab

include tools/tools.mk
-include dv/tests.mk
-include dv/accept.mk
include dv/formal/formal.mk

# Lint: every shipped build, both tools, no warning left. The runs are independent and run side
# by side. At NS = 128 a single Verilator run of tg_top takes about ten minutes on one thread, so
# there Verilator lints each unit at the parameters tg_top gives it, and tg_top against copies of
# the units that hold only their ports. A unit's lint reports whatever it would report inside
# tg_top, and the port copies keep every width and direction that tg_top connects.
LINT_NS := 8 128
LINT_SPLIT_NS := 128
LINT_JOBS ?= $(shell n=$(JOBS); echo $$((n < 4 ? n : 4)))
LINT_TOP ?= tg_top
lint_params = $(if $(filter tg_seq,$(LINT_TOP)),,$(1)NS=$(2))

# Largest first, so that the longest run starts at once
LINT_UNITS := tg_cdc tg_mimo tg_cpr tg_tr tg_foe tg_srcmon tg_ingress tg_demap tg_frm tg_foe_prerotator \
	tg_csr tg_seq
LINT_STUBS := $(BUILD)/lint/unit_stubs.v
LINT_RUNS := $(foreach ns,$(LINT_NS),$(if $(filter $(ns),$(LINT_SPLIT_NS)),\
	$(foreach unit,$(LINT_UNITS) top,lint-verilator-$(ns)-$(unit)),lint-verilator-$(ns)) lint-slang-$(ns))

lint:
	@$(MAKE) --no-print-directory -j $(LINT_JOBS) $(LINT_RUNS)

lint-verilator-%:
	@/usr/bin/time -f "lint verilator $(LINT_TOP) NS=$*: %e s wall, %U s CPU, %M KB" \
		$(VERILATOR) --lint-only -Wall -f $(RTL_F) $(MACROS) --top-module $(LINT_TOP) $(call lint_params,-G,$*)

lint-slang-%:
	@/usr/bin/time -f "lint slang $(LINT_TOP) NS=$*: %e s wall, %U s CPU, %M KB" \
		slang --quiet -Wextra -Werror --error-limit=0 -f $(RTL_F) $(MACROS) --top $(LINT_TOP) $(call lint_params,-G ,$*)

$(LINT_STUBS): dv/lint/unit_stubs.py $(RTL_F) $(wildcard rtl/*/*.v)
	@mkdir -p $(@D)
	$(PYTHON) $< --out $@ $(foreach unit,$(LINT_UNITS),$(wildcard rtl/*/$(unit).v))

define lint_split_rule
lint-verilator-$(1)-%:
	@/usr/bin/time -f "lint verilator $$* NS=$(1): %e s wall, %U s CPU, %M KB" \
		$$(VERILATOR) --lint-only -Wall -f $$(RTL_F) $$(MACROS) --top-module $$* $$(if $$(filter tg_seq,$$*),,-GNS=$(1)) \
		$$(filter-out $$(shell cat $$(RTL_F)),$$(wildcard rtl/*/$$*.v))

lint-verilator-$(1)-top: $$(LINT_STUBS)
	@/usr/bin/time -f "lint verilator tg_top on unit ports NS=$(1): %e s wall, %U s CPU, %M KB" \
		$$(VERILATOR) --lint-only -Wall +incdir+rtl/include $$(LINT_STUBS) rtl/top/tg_top.v --top-module tg_top -GNS=$(1)
endef
$(foreach ns,$(LINT_SPLIT_NS),$(eval $(call lint_split_rule,$(ns))))

# The regression collects coverage unless COVERAGE=0 is given
test:
	$(PYTHON) dv/regress.py $(if $(filter 0,$(COVERAGE)),,--coverage)

coverage:
	$(PYTHON) dv/coverage/judge.py

# Deliberate test bugs, each on a copy of the tree
MUTANT_UNITS ?=

mutants:
	$(PYTHON) dv/mutants/run.py --units "$(MUTANT_UNITS)"

# Unit testbenches: dv/units/<unit>/tb.cpp drives tg_<unit> directly.
# An optional dv/units/<unit>/gen.py writes stimulus and references into the build folder first.
define unit_rule
$(BUILD)/unit_$(1)_ns$$(NS)$$(COV_SUFFIX)/Vtg_$(1): $$(wildcard rtl/*/*.v rtl/include/*.vh dv/sva/*.sv dv/units/$(1)/*.cpp dv/units/$(1)/*.h dv/units/*.h dv/model/*.h dv/model/*.cpp dv/tb/*.h $$(COV_HOOK))
	@mkdir -p $$(@D)
	$$(VERILATOR) $$(VFLAGS) $$(if $$(filter seq,$(1)),,-GNS=$$(NS)) -Mdir $$(@D) --top-module tg_$(1) -o Vtg_$(1) \
		-f $$(RTL_F) $$(MACROS) $$(if $$(wildcard $$(SVA_F)),-f $$(SVA_F)) $$(call cov_vflags,tg_$(1)) \
		$$(wildcard dv/units/$(1)/*.sv) dv/units/$(1)/tb.cpp $$(wildcard dv/model/*.cpp) > $$(@D).log 2>&1 \
		|| (tail -40 $$(@D).log; exit 1)

build-unit-$(1): $(BUILD)/unit_$(1)_ns$$(NS)$$(COV_SUFFIX)/Vtg_$(1)

unit-$(1): $(BUILD)/unit_$(1)_ns$$(NS)$$(COV_SUFFIX)/Vtg_$(1)
	@if [ -f dv/units/$(1)/gen.py ]; then $$(PYTHON) dv/units/$(1)/gen.py --ns $$(NS) --seed $$(SEED) --out $(BUILD)/unit_$(1)_ns$$(NS)$$(COV_SUFFIX); fi
	cd $(BUILD)/unit_$(1)_ns$$(NS)$$(COV_SUFFIX) && $$(COV_ENV) ./Vtg_$(1) +verilator+rand+reset+2 +verilator+seed+$$(SEED) +seed=$$(SEED) +ns=$$(NS) $$(ARGS)
endef
$(foreach u,$(UNITS),$(eval $(call unit_rule,$(u))))

# Model checks: dv/mcheck/<unit>.cpp runs tg_<unit> beside its bit-true model from dv/model/
define mcheck_rule
$(BUILD)/mcheck_$(1)_ns$$(NS)$$(COV_SUFFIX)/Vtg_$(1): $$(wildcard rtl/*/*.v rtl/include/*.vh dv/sva/*.sv dv/mcheck/$(1).cpp dv/mcheck/*.h dv/model/*.h dv/model/*.cpp $$(COV_HOOK))
	@mkdir -p $$(@D)
	$$(VERILATOR) $$(VFLAGS) -GNS=$$(NS) -Mdir $$(@D) --top-module tg_$(1) -o Vtg_$(1) \
		-f $$(RTL_F) $$(MACROS) $$(if $$(wildcard $$(SVA_F)),-f $$(SVA_F)) $$(call cov_vflags,tg_$(1)) \
		$$(if $$(filter $(1),$$(MCHECK_BLOCKS)),$$(wildcard rtl/*/tg_$(1).v)) \
		dv/mcheck/$(1).cpp $$(wildcard dv/model/*.cpp) > $$(@D).log 2>&1 \
		|| (tail -40 $$(@D).log; exit 1)

mcheck-$(1): $(BUILD)/mcheck_$(1)_ns$$(NS)$$(COV_SUFFIX)/Vtg_$(1)
	cd $(BUILD)/mcheck_$(1)_ns$$(NS)$$(COV_SUFFIX) && $$(COV_ENV) ./Vtg_$(1) +verilator+rand+reset+2 +verilator+seed+$$(SEED) +seed=$$(SEED) +ns=$$(NS) $$(ARGS)
endef
# Blocks with a model check of their own but no unit testbench
MCHECK_BLOCKS := foe_prerotator

$(foreach u,$(UNITS) $(MCHECK_BLOCKS),$(eval $(call mcheck_rule,$(u))))

clean:
	rm -rf $(BUILD)
