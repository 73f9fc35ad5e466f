# Sobral-BISR build and check targets

BUILD ?= build
JOBS ?= $(shell nproc)
FILELIST := rtl/sbr_top.f

# shipped builds: default, and the two other hub sizes of the chain test
BUILDS := default small mid
PARAMS_default :=
PARAMS_small := -GHUB_ID=4\'d1 -GNUM_MEMS=2 -GADDR_W=9 -GNUM_SEGS=8
PARAMS_mid := -GHUB_ID=4\'d3 -GNUM_MEMS=4 -GADDR_W=10 -GNUM_SEGS=64

include tools/tools.mk
-include dv/murphi/model.mk
-include dv/coverage.mk
-include dv/formal/formal.mk

.PHONY: all ci lint test elab model mutants tool-check clean

all: lint test elab

ci: lint test elab

lint: $(foreach b,$(BUILDS),lint-$(b))

lint-%:
	verilator --lint-only -Wall rtl/lint.vlt -f $(FILELIST) --top-module sbr_top $(PARAMS_$*)
	slang --quiet -Werror -f $(FILELIST) --top sbr_top $(subst -G,-G ,$(PARAMS_$*))
	@echo "lint $*: clean"

test: tool-check
	python3 dv/run_tests.py --jobs $(JOBS) --build $(BUILD)/test \
	  --sim verilator:dv/sim/verilator.sh $(addprefix --sim ,$(TOOL_SIMS))

elab: tool-check
	@mkdir -p $(BUILD)/elab
	$(call elab_build,default,)

clean:
	rm -rf $(BUILD)

mutants: tool-check
	python3 dv/mutants/run.py --jobs $(JOBS) --build $(BUILD)/mutants --driver $(MUTANT_DRIVER) $(if $(MUTANT_IDS),--ids $(MUTANT_IDS))
