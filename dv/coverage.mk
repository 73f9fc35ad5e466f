# line and branch coverage of the RTL over the regression

COVERAGE_LISTS ?= $(or $(wildcard dv/tests/cases/regression.list),dv/unit/link_port/tests.list dv/tests/cases/chain.list)
COVERAGE_TOPS ?= tb_chain tb_sbr_link_port tb_link_port_smoke tb_sbr_link_rx tb_rx_fifo tb_credit
COVERAGE_EXTRA ?= $(if $(wildcard dv/cover/sbr_cover.sv),$(foreach top,$(COVERAGE_TOPS),--extra $(top)=dv/cover/sbr_cover.sv))

.PHONY: coverage coverage-report

coverage:
	python3 dv/coverage_report.py --jobs $(JOBS) --build $(BUILD)/coverage \
	  $(addprefix --list ,$(COVERAGE_LISTS)) $(COVERAGE_EXTRA)

coverage-report:
	python3 dv/coverage_report.py --report-only --build $(BUILD)/coverage
