# synthesis, simulation and equivalence tools of this project; every command that names one lives here

POPPY ?= poppy
GATESYN ?= gatesyn

# second simulator of the regression, next to the open one, under the neutral name that the
# test lists and reports use
TOOL_SIMS := event:tools/sim_poppy.sh

# mutants compile and run in one step on this simulator
MUTANT_DRIVER := tools/sim_poppy.sh

# structural checks of the elaborated design
define elab_build
	$(GATESYN) lint --top sbr_top --rules chip --no-latches --ours tools/macro_ports.sv --empty-blackboxes $(2) -f rtl/sbr_top.f > $(BUILD)/elab/$(1).log 2>&1 || { cat $(BUILD)/elab/$(1).log; exit 1; }
	@echo "elab $(1): clean"
endef

# synthesis of the default build at the slow corner; the report is build/synth/sbr_top/report.txt
.PHONY: synth

synth: tool-check
	GATESYN=$(GATESYN) SYNTH_DIR=$(BUILD)/synth/sbr_top SYNTH_THREADS=$(JOBS) tools/synth.sh sbr_top

tool-check:
	@command -v $(POPPY) > /dev/null || { echo "missing tool: $(POPPY)"; exit 1; }
	@command -v $(GATESYN) > /dev/null || { echo "missing tool: $(GATESYN)"; exit 1; }
