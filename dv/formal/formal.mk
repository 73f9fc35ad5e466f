# formal proofs of the link, command path, shift path, memory side units and logic BIST companion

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

# The formal front end takes no $onehot, so the companion's jobs read a copy of its control
# unit with $onehot(x) written as ($countones(x) == 1).
LBIST_CTRL_FV := $(FORMAL_DIR)/rtl/sbr_lbist_ctrl.sv

$(LBIST_CTRL_FV): rtl/sbr_lbist_ctrl.sv
	@mkdir -p $(dir $@)
	sed 's/\$$onehot(\([^()]*\))/($$countones(\1) == 1)/g' $< > $@

$(addprefix formal-,$(filter fv_lbist%,$(FORMAL_JOBS))): $(LBIST_CTRL_FV)

# sby exits non-zero on a failed assertion, an unreached cover or an undecided proof
$(addprefix formal-,$(FORMAL_JOBS)): formal-%: formal-tools
	@mkdir -p $(FORMAL_DIR)
	sby -f --prefix $(FORMAL_DIR)/$* dv/formal/$*.sby > $(FORMAL_DIR)/$*.log 2>&1 \
	  || { grep -E "summary|DONE|ERROR" $(FORMAL_DIR)/$*.log; exit 1; }
	@grep -E "DONE" $(FORMAL_DIR)/$*.log
