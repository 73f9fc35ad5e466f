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

# synthesis at the slow corner of the default build, then of the logic BIST companion at 32 chains
# with its own constraints; the reports are build/synth/sbr_top/report.txt and
# build/synth/sbr_lbist/report.txt
.PHONY: synth synth-top synth-lbist

synth: synth-top synth-lbist

synth-top: tool-check
	GATESYN=$(GATESYN) SYNTH_DIR=$(BUILD)/synth/sbr_top SYNTH_STAGES=$(BUILD)/synth/sbr_top/stages SYNTH_THREADS=$(JOBS) tools/synth.sh sbr_top

synth-lbist: tool-check
	GATESYN=$(GATESYN) SYNTH_DIR=$(BUILD)/synth/sbr_lbist SYNTH_STAGES=$(BUILD)/synth/sbr_lbist/stages SYNTH_FILELIST=$(LBIST_FILELIST) \
	  SYNTH_SDC="syn/sbr_lbist.sdc syn/sbr_lbist_synth.sdc" SYNTH_THREADS=$(JOBS) tools/synth.sh sbr_lbist

# equivalence of the netlists of the default build and of the companion with their RTL; make pnr runs
# pnr-eq on both routed netlists, and each verdict is reported before either fails the target
EQCHECK ?= eqcheck
NETLIST ?= $(BUILD)/pnr/flow/results/asap7/sbr_top/base/6_final.v
STAGES ?= $(BUILD)/pnr/synth/stages
LBIST_NETLIST ?= $(BUILD)/pnr/sbr_lbist/flow/results/asap7/sbr_lbist/base/6_final.v
LBIST_STAGES ?= $(BUILD)/pnr/sbr_lbist/synth/stages

eqcheck_cmd = GATESYN=$(GATESYN) EQCHECK=$(EQCHECK) EQ_THREADS=$(JOBS) EQ_TOP=$(4) EQ_FILELIST=$(5) tools/eqcheck.sh $(1) $(2) $(3)

define eqcheck_pair
	@command -v $(EQCHECK) > /dev/null || { echo "missing tool: $(EQCHECK)"; exit 1; }
	status=0; \
	$(call eqcheck_cmd,$(1),$(2),$(3),sbr_top,$(FILELIST)) || status=1; \
	$(call eqcheck_cmd,$(4),$(5),$(6),sbr_lbist,$(LBIST_FILELIST)) || status=1; \
	exit $$status
endef

.PHONY: pnr-eq synth-eq pnr-gl

pnr-eq: tool-check
	$(call eqcheck_pair,$(NETLIST),$(STAGES),$(BUILD)/pnr/eq,$(LBIST_NETLIST),$(LBIST_STAGES),$(BUILD)/pnr/sbr_lbist/eq)

synth-eq: tool-check
	$(call eqcheck_pair,$(BUILD)/synth/sbr_top/sbr_top.v,$(BUILD)/synth/sbr_top/stages,$(BUILD)/synth/eq,$(BUILD)/synth/sbr_lbist/sbr_lbist.v,$(BUILD)/synth/sbr_lbist/stages,$(BUILD)/synth/sbr_lbist/eq)

# gate-level tests of the synthesized netlists of the hub and of the companion at 32 chains
# (dv/tests/cases/gate.list)
GL_NETLIST ?= $(BUILD)/pnr/synth/sbr_top.v
GL_LBIST_NETLIST ?= $(BUILD)/pnr/sbr_lbist/synth/sbr_lbist.v

pnr-gl: tool-check
	tools/gl_files.sh $(BUILD)/pnr/gl sbr_top=$(GL_NETLIST) sbr_lbist=$(GL_LBIST_NETLIST)
	GL_FILES=$(abspath $(BUILD)/pnr/gl/netlist.f) python3 dv/run_tests.py --list dv/tests/cases/gate.list \
	  --jobs $(JOBS) --build $(BUILD)/pnr/gl/test --sim gate:tools/sim_gate.sh

# layout of the default build and of the companion at 32 chains, the layout check of both, then equivalence
# of the routed netlists and the gate-level tests; results under build/pnr and build/pnr/sbr_lbist
.PHONY: pnr pnr-top pnr-lbist pnr-check

pnr_run = GATESYN=$(GATESYN) LAYPNR=$$(command -v $(LAYPNR)) NUM_CORES=$(PNR_CORES)

pnr: pnr-top pnr-lbist
	$(MAKE) --no-print-directory pnr-check
	$(MAKE) --no-print-directory pnr-eq pnr-gl

pnr-top: tool-check
	@command -v $(LAYPNR) > /dev/null || { echo "missing tool: $(LAYPNR)"; exit 1; }
	$(pnr_run) tools/pnr.sh sbr_top syn/config.mk $(BUILD)/pnr

pnr-lbist: tool-check
	@command -v $(LAYPNR) > /dev/null || { echo "missing tool: $(LAYPNR)"; exit 1; }
	$(pnr_run) SYNTH_FILELIST=$(LBIST_FILELIST) SYNTH_SDC="syn/sbr_lbist.sdc syn/sbr_lbist_synth.sdc" \
	  tools/pnr.sh sbr_lbist syn/config_lbist.mk $(BUILD)/pnr/sbr_lbist

pnr-check:
	python3 syn/check_layout.py $(BUILD)/pnr/flow sbr_top $(BUILD)/pnr/sbr_lbist/flow sbr_lbist

tool-check:
	@command -v $(POPPY) > /dev/null || { echo "missing tool: $(POPPY)"; exit 1; }
	@command -v $(GATESYN) > /dev/null || { echo "missing tool: $(GATESYN)"; exit 1; }
