# Formal proofs, one folder per proof under dv/formal

FORMAL_PROOFS := cdc seq tr
FORMAL_DIR := $(BUILD)/formal
FORMAL_TIMEOUT ?= 600

.PHONY: formal $(addprefix formal-,$(FORMAL_PROOFS))

formal: $(addprefix formal-,$(FORMAL_PROOFS))

# An undecided proof ends with a nonzero status and fails the target like a counterexample.
$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	@mkdir -p $(FORMAL_DIR)
	cd dv/formal/$* && timeout $(FORMAL_TIMEOUT) sby -f tg_$*.sby -d $(CURDIR)/$(FORMAL_DIR)/$*
