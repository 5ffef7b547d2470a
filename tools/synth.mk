# Full-size synthesis, one stage per block, each resumable on its own

SYNTH_NS ?= 128
SYNTH_THREADS ?= 4
SYNTH_MEMORY_KB ?= 12000000
SYNTH_DIR := $(BUILD)/synth_ns$(SYNTH_NS)
SYNTH_KEEP := syn/repeated_modules.txt

# Smallest first, so the figures of the small units come early
SYNTH_UNITS := tg_seq tg_csr tg_frm tg_demap tg_ingress tg_srcmon tg_foe tg_foe_prerotator tg_cdc tg_tr tg_mimo tg_cpr
SYNTH_BLOCKS := $(SYNTH_UNITS) tg_top
SYNTH_RESULTS := $(foreach block,$(SYNTH_BLOCKS),$(SYNTH_DIR)/$(block)/flow040.txt)

synth_sources = $(wildcard rtl/include/*.vh rtl/common/*.v) $(if $(filter tg_top,$(1)),rtl/top/tg_top.v,$(wildcard rtl/$(word 2,$(subst _, ,$(1)))/*.v))
synth_ns = $(if $(shell grep -ls 'parameter NS' $(filter %/$(1).v,$(call synth_sources,$(1)))),$(SYNTH_NS))
synth_boxes = $(if $(filter tg_top,$(1)),$(SYNTH_UNITS))

.PHONY: synth synth-block synth-report

define synth_stage
$(SYNTH_DIR)/$(1)/flow040.txt: $(call synth_sources,$(1)) syn/constraints.sdc $(SYNTH_KEEP) tools/synth_block.tcl
	@mkdir -p $$(@D)
	@rm -f $$@
	@echo "synth $(1) NS=$(SYNTH_NS) started $$$$(date -u +%H:%M)"
	@ulimit -v $(SYNTH_MEMORY_KB); /usr/bin/time -v -o $$(@D)/time.txt \
		$(GATESYN) tools/synth_block.tcl $(1) "$(call synth_ns,$(1))" $$(@D) $(SYNTH_THREADS) \
		syn/constraints.sdc $(RTL_F) $(SYNTH_KEEP) "$(call synth_boxes,$(1))" $(SYNTH_LIBS) \
		> $$(@D)/synth.log 2>&1 || { tail -20 $$(@D)/synth.log; exit 1; }
	@grep "FLOW-040" $$(@D)/synth.log > $$@.part || { echo "$(1): no FLOW-040 in the log"; exit 1; }
	@grep "FLOW-046" $$(@D)/synth.log >> $$@.part || true
	@mv $$@.part $$@
	@grep -h "Elapsed\|Maximum resident" $$(@D)/time.txt
endef
$(foreach block,$(SYNTH_BLOCKS),$(eval $(call synth_stage,$(block))))

synth-block: flow-home $(SYNTH_DIR)/$(DESIGN)/flow040.txt

synth: flow-home $(SYNTH_RESULTS)
	$(PYTHON) tools/synth_report.py $(SYNTH_DIR) $(SYNTH_BLOCKS)

# The table from whatever stages have finished, failing on any that has not
synth-report:
	$(PYTHON) tools/synth_report.py $(SYNTH_DIR) $(SYNTH_BLOCKS)
