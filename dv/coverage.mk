# line and branch coverage of the RTL over the regression

COVERAGE_LISTS ?= dv/tests/cases/regression.list
# testbenches that hold a unit with cover points; the tester's own testbench compiles no package
COVERAGE_TOPS ?= tb_chain tb_sbr_link_port tb_link_port_smoke tb_sbr_link_rx tb_rx_fifo tb_credit \
  tb_router tb_engine tb_shift tb_memctl tb_lbist_1 tb_lbist_32 tb_lbist_40 tb_lbist_64
# the subset of them that holds the logic BIST companion
COVERAGE_LBIST_TOPS ?= tb_chain tb_lbist_1 tb_lbist_32 tb_lbist_40 tb_lbist_64
COVERAGE_EXTRA ?= $(if $(wildcard dv/cover/sbr_cover.sv),$(foreach top,$(COVERAGE_TOPS),--extra $(top)=dv/cover/sbr_cover.sv)) \
  $(foreach top,$(filter $(COVERAGE_LBIST_TOPS),$(COVERAGE_TOPS)),--extra $(top)=dv/cover/sbr_lbist_cover.sv)
# cover point files whose every point must be reached
COVERAGE_REQUIRED ?= dv/cover/sbr_lbist_cover.sv

# tests left out of the coverage run, each with its reason in a comment above it
COVERAGE_SKIP ?=
# a regular expression that restricts the run to the tests whose names match it
COVERAGE_ONLY ?=

.PHONY: coverage coverage-report

coverage:
	python3 dv/coverage_report.py --jobs $(JOBS) --build $(BUILD)/coverage \
	  $(addprefix --list ,$(COVERAGE_LISTS)) $(addprefix --skip ,$(COVERAGE_SKIP)) $(if $(COVERAGE_ONLY),--only '$(COVERAGE_ONLY)') \
	  $(COVERAGE_EXTRA) \
	  $(addprefix --require ,$(COVERAGE_REQUIRED))

coverage-report:
	python3 dv/coverage_report.py --report-only --build $(BUILD)/coverage $(addprefix --require ,$(COVERAGE_REQUIRED))
