# Sobral-BISR build and check targets

BUILD ?= build
JOBS ?= $(shell nproc)
FILELIST := rtl/sbr_top.f
LBIST_FILELIST := rtl/sbr_lbist.f

# shipped builds: default, and the two other hub sizes of the chain test
BUILDS := default small mid
PARAMS_default :=
PARAMS_small := -GHUB_ID=4\'d1 -GNUM_MEMS=2 -GADDR_W=9 -GNUM_SEGS=8
PARAMS_mid := -GHUB_ID=4\'d3 -GNUM_MEMS=4 -GADDR_W=10 -GNUM_SEGS=64

# logic BIST companion: 32 chains beside the default hub, 40 on the last hub of the chain test,
# and both ends of its range
LBIST_BUILDS := lbist32 lbist40 lbist1 lbist64
PARAMS_lbist32 :=
PARAMS_lbist40 := -GNUM_CHAINS=40
PARAMS_lbist1 := -GNUM_CHAINS=1
PARAMS_lbist64 := -GNUM_CHAINS=64

build_top = $(if $(filter $(1),$(LBIST_BUILDS)),sbr_lbist,sbr_top)
build_files = $(if $(filter $(1),$(LBIST_BUILDS)),$(LBIST_FILELIST),$(FILELIST))

include tools/tools.mk
-include dv/murphi/model.mk
-include dv/coverage.mk
-include dv/formal/formal.mk

.PHONY: all ci lint test test-coverage run-times elab model mutants tool-check clean

all: lint test elab

ci: lint test elab

lint: $(foreach b,$(BUILDS) $(LBIST_BUILDS),lint-$(b))

lint-%:
	verilator --lint-only -Wall rtl/lint.vlt -f $(call build_files,$*) --top-module $(call build_top,$*) $(PARAMS_$*)
	slang --quiet -Werror -f $(call build_files,$*) --top $(call build_top,$*) $(subst -G,-G ,$(PARAMS_$*))
	@echo "lint $*: clean"

test: tool-check
	python3 dv/run_tests.py --jobs $(JOBS) --build $(BUILD)/test \
	  --sim verilator:dv/sim/verilator.sh $(addprefix --sim ,$(TOOL_SIMS))

# make test and make coverage in one pass: the open simulator runs the entries of both in its coverage
# build, so no testbench is built or run twice there
test-coverage: tool-check
	python3 dv/run_tests.py --jobs $(JOBS) --build $(BUILD)/test --coverage $(BUILD)/coverage \
	  $(addprefix --list ,$(COVERAGE_LISTS)) $(addprefix --skip ,$(COVERAGE_SKIP)) $(COVERAGE_EXTRA) \
	  --sim verilator:dv/sim/verilator.sh $(addprefix --sim ,$(TOOL_SIMS)); \
	  status=$$?; python3 dv/coverage_report.py --report-only --build $(BUILD)/coverage \
	    $(addprefix --require ,$(COVERAGE_REQUIRED)) || status=1; exit $$status

# the table that orders the work of a clean tree, from the times that the last runs recorded
RUN_TIMES_FROM = $(wildcard $(BUILD)/test/times.tsv $(BUILD)/coverage/times.tsv $(BUILD)/mutants/times.tsv)

run-times:
	@test -n "$(RUN_TIMES_FROM)" || { echo "run-times: no times under $(BUILD)"; exit 1; }
	{ echo "# seconds of each build and run, written by make run-times from the runners' own times"; \
	  cat $(RUN_TIMES_FROM) \
	  | awk -F'\t' 'NF == 3 { seconds[$$1 FS $$2] = $$3 } END { for (key in seconds) print key FS seconds[key] }' \
	  | LC_ALL=C sort; } > dv/tests/run_times.tsv

elab: $(foreach b,default $(LBIST_BUILDS),elab-$(b))

elab-%: tool-check
	@mkdir -p $(BUILD)/elab
	$(call elab_build,$*,$(PARAMS_$*),$(call build_top,$*),$(call build_files,$*))

clean:
	rm -rf $(BUILD)

mutants: tool-check
	python3 dv/mutants/run.py --jobs $(JOBS) --build $(BUILD)/mutants --driver $(MUTANT_DRIVER) $(if $(MUTANT_IDS),--ids $(MUTANT_IDS))
