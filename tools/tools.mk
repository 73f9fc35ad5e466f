# synthesis, simulation and equivalence tools of this project; every command that names one lives here

POPPY ?= poppy
GATESYN ?= gatesyn
LAYPNR ?= laypnr
PNR_CORES ?= 4

# second simulator of the regression, next to the open one, under the neutral name that the
# test lists and reports use
TOOL_SIMS := event:tools/sim_poppy.sh

# mutants compile and run in one step on this simulator
MUTANT_DRIVER := tools/sim_poppy.sh

# structural checks of the elaborated design: build name, parameters, top and file list (the hub's
# unless given)
define elab_build
	$(GATESYN) lint --top $(or $(3),sbr_top) --rules chip --no-latches --ours tools/macro_ports.sv --empty-blackboxes $(2) -f $(or $(4),rtl/sbr_top.f) > $(BUILD)/elab/$(1).log 2>&1 || { cat $(BUILD)/elab/$(1).log; exit 1; }
	@echo "elab $(1): clean"
endef

# synthesis of the default build at the slow corner; the report is build/synth/sbr_top/report.txt
.PHONY: synth

synth: tool-check
	GATESYN=$(GATESYN) SYNTH_DIR=$(BUILD)/synth/sbr_top SYNTH_STAGES=$(BUILD)/synth/sbr_top/stages SYNTH_THREADS=$(JOBS) tools/synth.sh sbr_top

# synthesis of the logic BIST companion at 32 chains with the hub's constraints; the report is
# build/synth/sbr_lbist/report.txt
.PHONY: synth-lbist

synth-lbist: tool-check
	GATESYN=$(GATESYN) SYNTH_DIR=$(BUILD)/synth/sbr_lbist SYNTH_FILELIST=rtl/sbr_lbist.f SYNTH_THREADS=$(JOBS) tools/synth.sh sbr_lbist

# equivalence of a netlist of the default build with its RTL; make pnr runs pnr-eq on the routed netlist
EQCHECK ?= eqcheck
NETLIST ?= $(BUILD)/pnr/flow/results/asap7/sbr_top/base/6_final.v
STAGES ?= $(BUILD)/pnr/synth/stages

define eqcheck_run
	@command -v $(EQCHECK) > /dev/null || { echo "missing tool: $(EQCHECK)"; exit 1; }
	GATESYN=$(GATESYN) EQCHECK=$(EQCHECK) EQ_THREADS=$(JOBS) tools/eqcheck.sh $(1) $(2) $(3)
endef

.PHONY: pnr-eq synth-eq pnr-gl

pnr-eq: tool-check
	$(call eqcheck_run,$(NETLIST),$(STAGES),$(BUILD)/pnr/eq)

synth-eq: tool-check
	$(call eqcheck_run,$(BUILD)/synth/sbr_top/sbr_top.v,$(BUILD)/synth/sbr_top/stages,$(BUILD)/synth/eq)

# gate-level tests of the synthesized netlists of the hub and of the companion at 32 chains
# (dv/tests/cases/gate.list)
GL_NETLIST ?= $(BUILD)/pnr/synth/sbr_top.v
GL_LBIST_NETLIST ?= $(BUILD)/pnr/sbr_lbist/synth/sbr_lbist.v

pnr-gl: tool-check
	tools/gl_files.sh $(BUILD)/pnr/gl sbr_top=$(GL_NETLIST) sbr_lbist=$(GL_LBIST_NETLIST)
	GL_FILES=$(abspath $(BUILD)/pnr/gl/netlist.f) python3 dv/run_tests.py --list dv/tests/cases/gate.list \
	  --jobs $(JOBS) --build $(BUILD)/pnr/gl/test --sim gate:tools/sim_gate.sh

# layout of the default build, then equivalence of the routed netlist and the gate-level tests; results under build/pnr
.PHONY: pnr

pnr: tool-check
	@command -v $(LAYPNR) > /dev/null || { echo "missing tool: $(LAYPNR)"; exit 1; }
	GATESYN=$(GATESYN) LAYPNR=$$(command -v $(LAYPNR)) NUM_CORES=$(PNR_CORES) tools/pnr.sh $(BUILD)/pnr
	$(MAKE) --no-print-directory pnr-eq pnr-gl

tool-check:
	@command -v $(POPPY) > /dev/null || { echo "missing tool: $(POPPY)"; exit 1; }
	@command -v $(GATESYN) > /dev/null || { echo "missing tool: $(GATESYN)"; exit 1; }
