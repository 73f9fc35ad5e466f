# formal proofs of the link, command path, shift path and memory side units

BUILD ?= build
FORMAL_DIR := $(BUILD)/formal
FORMAL_JOBS := $(basename $(notdir $(wildcard dv/formal/*.sby)))
FORMAL_TOOLS := sby yosys yosys-abc yices-smt2 bitwuzla

.PHONY: formal formal-tools $(addprefix formal-,$(FORMAL_JOBS))

formal: $(addprefix formal-,$(FORMAL_JOBS))
	@echo "formal: $(words $(FORMAL_JOBS)) jobs passed"

formal-tools:
	@for tool in $(FORMAL_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done

# sby exits non-zero on a failed assertion, an unreached cover or an undecided proof
$(addprefix formal-,$(FORMAL_JOBS)): formal-%: formal-tools
	@mkdir -p $(FORMAL_DIR)
	sby -f --prefix $(FORMAL_DIR)/$* dv/formal/$*.sby > $(FORMAL_DIR)/$*.log 2>&1 \
	  || { grep -E "summary|DONE|ERROR" $(FORMAL_DIR)/$*.log; exit 1; }
	@grep -E "DONE" $(FORMAL_DIR)/$*.log
