# Simulation of the synthesized tg_top, outside CI

GATE_NS ?= 8
GATE_THREADS ?= 3
GATE_MEMORY_KB ?= 12000000
GATE_DIR := $(BUILD)/gate_ns$(GATE_NS)
GATE_NETLIST := $(GATE_DIR)/synth/tg_top.v

.PHONY: gate-test gate-synth

$(GATE_NETLIST): $(wildcard rtl/*/*.v rtl/include/*.vh) syn/constraints.sdc tools/synth_gate.tcl tools/synth_common.tcl
	@mkdir -p $(@D)
	@rm -f $@
	@ulimit -v $(GATE_MEMORY_KB); /usr/bin/time -v -o $(@D)/time.txt \
		$(GATESYN) tools/synth_gate.tcl tg_top $(GATE_NS) $(@D) $(GATE_THREADS) \
		syn/constraints.sdc $(RTL_F) $(SYNTH_LIBS) > $(@D)/synth.log 2>&1 \
		|| { tail -20 $(@D)/synth.log; exit 1; }
	@grep -h "FLOW-040\|FLOW-042" $(@D)/synth.log || { echo "no FLOW-040 in the synthesis log"; exit 1; }
	@grep -h "Elapsed\|Maximum resident" $(@D)/time.txt

gate-synth: flow-home $(GATE_NETLIST)

# Worst paths into each unit from the registers of the others, in the flat netlist. Fails on a
# negative slack, and on a unit whose report is missing or holds no slack. tg_top's own reset
# register does not survive as a register of its own in the flat netlist, so it has no group.
GATE_UNIT_GROUPS := u_ingress u_prerotator u_cdc u_tr u_mimo u_srcmon u_foe u_cpr u_frm u_demap u_seq u_csr

.PHONY: between-units

between-units: flow-home $(GATE_NETLIST)
	@failed=0; \
	for group in $(GATE_UNIT_GROUPS); do \
		report=$(GATE_DIR)/synth/between_units/$$group.txt; \
		line=$$(grep -m1 "^Endpoint .*, slack " $$report 2>/dev/null); \
		slack=$$(echo "$$line" | sed -n 's/.*, slack \(-\{0,1\}[0-9][0-9.]*\),.*/\1/p'); \
		if [ -z "$$slack" ]; then echo "$$group: no path between units found in $$report"; failed=1; continue; fi; \
		echo "$$group: $$line"; \
		case "$$slack" in -*) failed=1;; esac; \
	done; \
	[ $$failed -eq 0 ] || { echo "between-units: failed"; exit 1; }

# Cell models of the kit, timing left out
GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS = $(wildcard $(GATE_CELL_DIR)/asap7sc7p5t_*_RVT_TT_*.v) $(GATE_CELL_DIR)/empty.v
GATE_RUN := $(GATE_DIR)/clean_s$(SEED)
# The clean case has 40,000 cycles, which the netlist ran in about 6 minutes on a loaded machine.
# A DPI library that starts a thread keeps Poppy in its slower form (note 1522), some 40 times
# slower here, so the bridge runs the testbench inside an imported task instead.
GATE_TIMEOUT ?= 3600
GATE_SIM_THREADS ?= 2

.PHONY: gate-reset gate-clean gate-bridge

# Reset from X in four states, with the netlist's registers holding no initial value
gate-reset: flow-home $(GATE_NETLIST)
	cd $(GATE_DIR) && /usr/bin/time -f "gate reset: %e s wall, %M KB" $(POPPY) sim -nospecify --threads $(GATE_SIM_THREADS) --top tb_gate_reset \
		-GNS=$(GATE_NS) $(CURDIR)/dv/gate/tb_gate_reset.sv $(abspath $(GATE_NETLIST)) $(GATE_CELLS) \
		> reset.log 2>&1; status=$$?; grep -v "warning" reset.log | tail -25; \
		[ $$status -eq 0 ] && grep -q "gate reset: PASS" reset.log

# The clean top-level test on the netlist in four states, every register from a random value.
# The C++ testbench of the RTL tests is built as a DPI library beside a stand-in for the
# translated model, because poppy verilate needs about 7.8 KB a cell (3.4 GB for the 440,000
# cells of tg_cdc), which is some 15 GB for the flat netlist.
VERILATOR_ROOT_DIR = $(shell $(VERILATOR) --getenv VERILATOR_ROOT)
GATE_BRIDGE := $(GATE_DIR)/bridge/gate_bridge.so
GATE_BRIDGE_INCLUDES = -Idv/gate/shim -I$(VERILATOR_ROOT_DIR)/include -I$(VERILATOR_ROOT_DIR)/include/vltstd \
	-Idv/tb -Idv/model -Isw

$(GATE_BRIDGE): dv/gate/gate_bridge.cpp dv/gate/shim/Vtg_top.h $(wildcard dv/tb/*.cpp dv/tb/*.h sw/*.h)
	@mkdir -p $(@D)
	$(CXX) -O1 -std=c++17 -fPIC -shared -pthread -DGATE_NS=$(GATE_NS) $(GATE_BRIDGE_INCLUDES) -o $@ \
		dv/gate/gate_bridge.cpp $(VERILATOR_ROOT_DIR)/include/verilated.cpp \
		$(VERILATOR_ROOT_DIR)/include/verilated_threads.cpp

gate-bridge: $(GATE_BRIDGE)

# The bench's own checks, then every beat against the bit-true model. gate-compare repeats the
# comparison on a finished run folder without simulating again.
GATE_BITTRUE := $(BUILD)/accept/bittrue

.PHONY: gate-compare

gate-clean: flow-home $(GATE_NETLIST) $(GATE_BRIDGE) $(GATE_BITTRUE)
	@mkdir -p $(GATE_RUN)
	$(PYTHON) dv/py/channel.py --case dv/tests/cases/clean.json --ns $(GATE_NS) --seed $(SEED) --out $(GATE_RUN)
	@cd $(GATE_RUN) && timeout $(GATE_TIMEOUT) /usr/bin/time -f "gate clean: %e s wall, %M KB" \
		$(POPPY) sim -nospecify --threads $(GATE_SIM_THREADS) -initreg random:$(SEED) --top tb_gate_clean \
		-GNS=$(GATE_NS) $(CURDIR)/dv/gate/tb_gate_clean.sv $(abspath $(GATE_NETLIST)) $(GATE_CELLS) \
		-sv_lib $(abspath $(basename $(GATE_BRIDGE))) +test=clean +stim=. +seed=$(SEED) > clean.log 2>&1; \
		status=$$?; grep -v "warning" clean.log | tail -25; \
		[ $$status -eq 0 ] && grep -q "PASS clean" clean.log; bench=$$?; \
		$(MAKE) --no-print-directory -C $(CURDIR) gate-compare SEED=$(SEED) && exit $$bench

gate-compare: $(GATE_BITTRUE)
	@cd $(GATE_RUN) && rm -f bittrue.txt && $(abspath $(GATE_BITTRUE)) . > bittrue.log 2>&1; \
		grep -v "model states" bittrue.log; \
		awk '$$1 == "symbols" {symbols = $$2} $$1 == "mismatches" {wrong = $$2} \
			END {if (symbols > 0 && wrong == 0) exit 0; print "gate clean: netlist and bit-true model differ"; exit 1}' \
			bittrue.txt

# The clean bench on the RTL, which must pass before a failure of gate-clean can be put on the
# netlist. The bench gives tg_top its NS under GATE_RTL, because -G reaches only the top module
# and the RTL would otherwise build at its default of 128. tg_top starts from random two-state
# values, as in the RTL tests. From x in four states the RTL never raises tg_cpr's lock on the
# clean case, so that start cannot judge the bench.
GATE_RTL_RUN := $(GATE_DIR)/clean_rtl_s$(SEED)
GATE_RTL_START ?= --two-state=random:$(SEED) --two-state-module tg_top

.PHONY: gate-clean-rtl

gate-clean-rtl: $(GATE_BRIDGE)
	@mkdir -p $(GATE_RTL_RUN)
	sed 's#rtl/#$(CURDIR)/rtl/#' $(RTL_F) > $(GATE_RTL_RUN)/rtl.f
	$(PYTHON) dv/py/channel.py --case dv/tests/cases/clean.json --ns $(GATE_NS) --seed $(SEED) --out $(GATE_RTL_RUN)
	cd $(GATE_RTL_RUN) && timeout $(GATE_TIMEOUT) /usr/bin/time -f "rtl clean: %e s wall, %M KB" \
		$(POPPY) sim --threads $(GATE_SIM_THREADS) $(GATE_RTL_START) --top tb_gate_clean -GNS=$(GATE_NS) \
		+define+GATE_RTL -f rtl.f $(addprefix $(CURDIR)/,$(MACROS)) $(CURDIR)/dv/gate/tb_gate_clean.sv \
		-sv_lib $(abspath $(basename $(GATE_BRIDGE))) +test=clean +stim=. +seed=$(SEED) > clean.log 2>&1; \
		status=$$?; grep -v "warning" clean.log | tail -25; \
		[ $$status -eq 0 ] && grep -q "PASS clean" clean.log

# Both checks, each run even where the other fails
gate-test: flow-home
	@failed=""; \
	$(MAKE) --no-print-directory gate-reset || failed="$$failed reset"; \
	$(MAKE) --no-print-directory gate-clean || failed="$$failed clean"; \
	if [ -n "$$failed" ]; then echo "gate-test failed:$$failed"; exit 1; fi; echo "gate-test: PASS"
