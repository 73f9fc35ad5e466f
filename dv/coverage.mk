# line and branch coverage of the RTL over the regression

COVERAGE_LISTS ?= dv/tests/cases/regression.list
# testbenches that hold a unit with cover points; the tester's own testbench compiles no package
COVERAGE_TOPS ?= tb_chain tb_sbr_link_port tb_link_port_smoke tb_sbr_link_rx tb_rx_fifo tb_credit \
  tb_router tb_engine tb_shift tb_memctl
COVERAGE_EXTRA ?= $(if $(wildcard dv/cover/sbr_cover.sv),$(foreach top,$(COVERAGE_TOPS),--extra $(top)=dv/cover/sbr_cover.sv))

# tests left out of the coverage run, each with its reason in a comment above it
COVERAGE_SKIP ?=

.PHONY: coverage coverage-report

coverage:
	python3 dv/coverage_report.py --jobs $(JOBS) --build $(BUILD)/coverage \
	  $(addprefix --list ,$(COVERAGE_LISTS)) $(addprefix --skip ,$(COVERAGE_SKIP)) $(COVERAGE_EXTRA)

coverage-report:
	python3 dv/coverage_report.py --report-only --build $(BUILD)/coverage
