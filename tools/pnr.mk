# Commands of the team's synthesis, layout and equivalence tools, one unit at a time

LAYPNR ?= laypnr
EQCHECK ?= eqcheck
DESIGN ?= tg_seq
IMPL_THREADS ?= 4
IMPL := $(BUILD)/impl
UNIT_DIR = $(IMPL)/$(DESIGN)_ns$(NS)
UNIT_NS = $(if $(shell grep -ls 'parameter NS' rtl/*/$(DESIGN).v),$(NS))
UNIT_TOPS := $(addprefix tg_,$(UNITS))

# Units built with every register kept under its source name, so that equivalence finds them
KEEP_REGISTER_UNITS ?= tg_cdc tg_tr
KEEP_REGISTERS = $(if $(filter $(DESIGN),$(KEEP_REGISTER_UNITS)),1,0)

.PHONY: synth-unit synth-units pnr pnr-flow pnr-from-cts pnr-report eqcheck-unit

# Unit synthesis at the slow corner
synth-unit: flow-home
	rm -rf $(UNIT_DIR)/synth
	mkdir -p $(UNIT_DIR)/synth
	SYNTH_KEEP_REGISTERS=$(KEEP_REGISTERS) /usr/bin/time -f "synthesis wall %e s, peak %M KB" \
		$(GATESYN) tools/synth_unit.tcl $(DESIGN) "$(UNIT_NS)" $(UNIT_DIR)/synth $(IMPL_THREADS) \
		syn/constraints.sdc $(RTL_F) $(SYNTH_LIBS) > $(UNIT_DIR)/synth/synth.log 2>&1 \
		|| (tail -20 $(UNIT_DIR)/synth/synth.log; exit 1)
	grep "FLOW-040\|FLOW-042\|FLOW-046\|^synthesis wall" $(UNIT_DIR)/synth/synth.log

# Every unit in turn, going on past a unit that fails
synth-units: flow-home
	@mkdir -p $(IMPL)
	@for top in $(UNIT_TOPS); do \
		echo "== $$top NS=$(NS)"; \
		$(MAKE) --no-print-directory synth-unit DESIGN=$$top NS=$(NS) || echo "$$top: synthesis failed"; \
	done

# Layout under the stock flow with the router as its OpenROAD, from the unit's own netlist.
# The flow's synthesis step then only copies that netlist, but it still starts Yosys to do so.
FLOW_DIR = $(abspath $(UNIT_DIR))/flow
FLOW_RESULTS = $(FLOW_DIR)/results/asap7/$(DESIGN)_ns$(NS)/base
FLOW_ARGS = -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk DESIGN=$(DESIGN) NS=$(NS) \
	WORK_HOME=$(FLOW_DIR) NUM_CORES=$(IMPL_THREADS) \
	OPENROAD_EXE=$(shell command -v $(LAYPNR)) YOSYS_EXE=$(shell command -v yosys) \
	SYNTH_NETLIST_FILES=$(abspath $(UNIT_DIR)/synth/$(DESIGN).v)

pnr: synth-unit
	$(MAKE) --no-print-directory pnr-flow pnr-report eqcheck-unit DESIGN=$(DESIGN) NS=$(NS)

pnr-flow: flow-home
	rm -rf $(FLOW_DIR)
	mkdir -p $(FLOW_DIR)
	cd $(FLOW_DIR) && /usr/bin/time -f "flow wall %e s, peak %M KB" $(MAKE) $(FLOW_ARGS) > flow.log 2>&1 \
		|| (tail -30 flow.log; exit 1)
	tail -1 $(FLOW_DIR)/flow.log

# Layout again from clock tree synthesis on the placement of the last run, for a setting that
# acts only from there, such as the hold margin. The flow's make would redo every stage unless
# it is told to keep the netlist that it copied.
pnr-from-cts: flow-home
	cd $(FLOW_DIR) && $(MAKE) $(FLOW_ARGS) clean_cts > clean_cts.log 2>&1
	cd $(FLOW_DIR) && /usr/bin/time -f "flow wall %e s, peak %M KB" $(MAKE) $(FLOW_ARGS) \
		-o $(FLOW_RESULTS)/1_2_yosys.v -o $(FLOW_RESULTS)/1_2_yosys.sdc > flow_cts.log 2>&1 \
		|| (tail -30 flow_cts.log; exit 1)
	tail -1 $(FLOW_DIR)/flow_cts.log

# Open nets, router violations, and setup and hold at both corners. corners.tcl exits with an
# error on any of them. The router's own count of its last iteration (DRT-0199) must be found and
# be 0 as well.
ROUTE_LOG = $(FLOW_DIR)/logs/asap7/$(DESIGN)_ns$(NS)/base/5_2_route.log

pnr-report:
	cd $(FLOW_DIR) && $(MAKE) $(FLOW_ARGS) run RUN_SCRIPT=$(CURDIR)/syn/pnr/corners.tcl \
		RUN_LOG_NAME_STEM=corners > corners.log 2>&1; status=$$?; \
		grep "^signal nets\|^router violations\|^corner\|^layout check" corners.log; \
		[ $$status -eq 0 ] || { tail -5 corners.log; echo "pnr-report: layout check failed"; exit 1; }
	@count=$$(grep -h "DRT-0199" $(ROUTE_LOG) | tail -1 | sed -n 's/.*Number of violations = \([0-9][0-9]*\)\.*$$/\1/p'); \
		echo "router's last count of violations: $${count:-not found}"; \
		[ -n "$$count" ] || { echo "pnr-report: no violation count in $(ROUTE_LOG)"; exit 1; }; \
		[ "$$count" -eq 0 ] || { echo "pnr-report: $$count router violations"; exit 1; }

# Equivalence of the routed netlist to the RTL. The checker refuses inputs in its own folder,
# so they sit one folder below it. EQ_NETLIST and EQ_DIR let the same check take the
# synthesized netlist, and EQ_RSS caps the checker's memory in GB.
EQ_DIR ?= $(UNIT_DIR)/eqcheck
EQ_NETLIST ?= $(FLOW_RESULTS)/6_final.v
# tg_cdc's check took 3,825 s of wall time at a load of 20 to 35
EQ_WALL ?= $(if $(filter tg_cdc,$(DESIGN)),14400,1800)
EQ_RSS ?=
# The reset that the check applies, as name: value pairs
EQ_RESET ?=
EQ_RESET_CYCLES ?= 2
empty :=
space := $(empty) $(empty)
comma := ,
# Read when the job is written, because the reference and its findings may only then exist
EQ_GOLDEN_X = $$(grep -qsE '^(x|undriven|full_case|parallel_case) ' $(UNIT_DIR)/synth/ref.found && echo dont_care || echo free)
EQ_LIB_LIST = $(subst $(space),$(comma)$(space),$(foreach lib,$(SYNTH_LIBS),'$(lib)'))

eqcheck-unit:
	rm -rf $(EQ_DIR)
	mkdir -p $(EQ_DIR)/in
	test -f $(UNIT_DIR)/synth/ref.v || $(GATESYN) ref --top $(DESIGN) $(addprefix --lib ,$(SYNTH_LIBS)) \
		$(if $(UNIT_NS),-G NS=$(NS)) -f $(RTL_F) -o $(UNIT_DIR)/synth/ref.v \
		--findings $(UNIT_DIR)/synth/ref.found > $(EQ_DIR)/ref.log 2>&1
	cp $(UNIT_DIR)/synth/ref.v $(UNIT_DIR)/synth/ref.v.boxes $(EQ_DIR)/in/
	cp $(EQ_NETLIST) $(EQ_DIR)/in/net.v
	cp -r $(UNIT_DIR)/synth/stages $(EQ_DIR)/in/stages
	printf '%s\n' \
		"input_paths:" \
		"  - ['in/ref.v', 'in/ref.v.boxes']" \
		"  - ['in/net.v', 'in/ref.v.boxes']" \
		"verilog_design1_top: '$(DESIGN)'" \
		"verilog_design2_top: '$(DESIGN)'" \
		"liberty_files: [$(EQ_LIB_LIST)]" \
		"mode: replace" \
		"golden_x: $(EQ_GOLDEN_X)" \
		"coarse_cells: true" \
		"clock: ['clk']" \
		"hints: ['in/stages']" \
		"ignored_cells: ['TAPCELL_ASAP7_75t_R', 'FILLER_ASAP7_75t_R', 'FILLERxp5_ASAP7_75t_R', 'DECAPx1_ASAP7_75t_R', 'DECAPx2_ASAP7_75t_R', 'DECAPx4_ASAP7_75t_R', 'DECAPx6_ASAP7_75t_R', 'DECAPx10_ASAP7_75t_R']" \
		"threads: $(IMPL_THREADS)" \
		"budget_wall_s: $(EQ_WALL)" \
		$(if $(EQ_RSS),"budget_rss_gb: $(EQ_RSS)") \
		$(if $(EQ_RESET),"reset: {$(EQ_RESET)}" "reset_cycles: $(EQ_RESET_CYCLES)") \
		"report_json: report.json" \
		"log_file: eqcheck.log" > $(EQ_DIR)/job.yaml
	cd $(EQ_DIR) && /usr/bin/time -f "eqcheck wall %e s, peak %M KB" $(EQCHECK) --config job.yaml > run.log 2>&1; \
		status=$$?; tail -5 run.log; echo "eqcheck exit $$status"; exit $$status

# The check in two steps, for a unit whose routed netlist has no verdict against the RTL in one:
# the routed netlist against the synthesized one register by register, then the synthesized
# netlist against the RTL with the synthesis stages as hints, which end at that netlist.
# The router renames no register, so the first step needs no hints.
EQ_ROUTE_DIR = $(UNIT_DIR)/eqcheck_route

.PHONY: eqcheck-route eqcheck-split

eqcheck-route:
	rm -rf $(EQ_ROUTE_DIR)
	mkdir -p $(EQ_ROUTE_DIR)/in
	cp $(UNIT_DIR)/synth/$(DESIGN).v $(EQ_ROUTE_DIR)/in/synth.v
	cp $(FLOW_RESULTS)/6_final.v $(EQ_ROUTE_DIR)/in/net.v
	printf '%s\n' \
		"input_paths:" \
		"  - ['in/synth.v']" \
		"  - ['in/net.v']" \
		"verilog_design1_top: '$(DESIGN)'" \
		"verilog_design2_top: '$(DESIGN)'" \
		"liberty_files: [$(EQ_LIB_LIST)]" \
		"registers: paired" \
		"clock: ['clk']" \
		"ignored_cells: ['TAPCELL_ASAP7_75t_R', 'FILLER_ASAP7_75t_R', 'FILLERxp5_ASAP7_75t_R', 'DECAPx1_ASAP7_75t_R', 'DECAPx2_ASAP7_75t_R', 'DECAPx4_ASAP7_75t_R', 'DECAPx6_ASAP7_75t_R', 'DECAPx10_ASAP7_75t_R']" \
		"threads: $(IMPL_THREADS)" \
		"budget_wall_s: $(EQ_WALL)" \
		"report_json: report.json" \
		"log_file: eqcheck.log" > $(EQ_ROUTE_DIR)/job.yaml
	cd $(EQ_ROUTE_DIR) && /usr/bin/time -f "eqcheck wall %e s, peak %M KB" $(EQCHECK) --config job.yaml > run.log 2>&1; \
		status=$$?; tail -5 run.log; echo "eqcheck exit $$status"; exit $$status

eqcheck-split: eqcheck-route
	$(MAKE) --no-print-directory eqcheck-unit DESIGN=$(DESIGN) NS=$(NS) \
		EQ_DIR=$(UNIT_DIR)/eqcheck_synth EQ_NETLIST=$(UNIT_DIR)/synth/$(DESIGN).v
