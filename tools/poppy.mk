# Unit testbenches under the team's simulator, built with the unit rule's flags and bound checkers

POPPY_UNITS ?= cdc frm demap csr seq tr
POPPY_DIR := $(BUILD)/formal/poppy_ns$(NS)

.PHONY: alt-sim-test

alt-sim-test:
	@mkdir -p $(POPPY_DIR); failed=""; \
	for unit in $(POPPY_UNITS); do \
		dir=$(POPPY_DIR)/unit_$$unit; \
		params=$$([ $$unit = seq ] || echo -GNS=$(NS)); \
		extra=$$(ls dv/units/$$unit/*.sv 2>/dev/null); \
		if ! nice -n 10 $(POPPY) verilate $(VFLAGS) $$params -Mdir $$dir --top-module tg_$$unit -o Vtg_$$unit \
			-f $(RTL_F) $(MACROS) -f $(SVA_F) $$extra dv/units/$$unit/tb.cpp $(wildcard dv/model/*.cpp) \
			> $$dir.build.log 2>&1; then \
			echo "poppy $$unit: FAIL (build, see $$dir.build.log)"; failed="$$failed $$unit"; continue; \
		fi; \
		if [ -f dv/units/$$unit/gen.py ] && ! $(PYTHON) dv/units/$$unit/gen.py --ns $(NS) --seed $(SEED) --out $$dir \
			> $$dir.gen.log 2>&1; then \
			echo "poppy $$unit: FAIL (stimulus)"; failed="$$failed $$unit"; continue; \
		fi; \
		if (cd $$dir && ./Vtg_$$unit +verilator+rand+reset+2 +verilator+seed+$(SEED) +seed=$(SEED) +ns=$(NS)) \
			> $$dir.run.log 2>&1; then \
			echo "poppy $$unit: PASS"; \
		else \
			echo "poppy $$unit: FAIL (run, see $$dir.run.log)"; failed="$$failed $$unit"; \
		fi; \
	done; \
	[ -z "$$failed" ] || { echo "alt-sim-test failed:$$failed"; exit 1; }
