# Line and branch coverage of the RTL over the unit and top-level tests
#
# Each test runs through its own make target, with its build folder and the Verilator command
# overridden on that make's command line, so the tests themselves are unchanged.

COV_BUILD := build/cov
COV_FLAGS := --coverage-line --coverage-user
COV_UNIT_FILES := dv/cov/mw_cov_dump.sv dv/cov/mw_cov_unit_bind.sv dv/sva/mw_cover_chk.sv
COV_TOP_FILES := dv/cov/mw_cov_dump.sv dv/cov/mw_cov_top_bind.sv
COV_JOBS ?= 2
COV_TOP_JOBS ?= 2

# Unit tests with a testbench in dv/unit, then the top-level tests
COV_UNIT_TESTS = $(foreach test,$(UNIT_TESTS),$(if $(wildcard dv/unit/$(word 2,$(subst -, ,$(test)))/unit.mk),$(test)))

.PHONY: coverage coverage-report

coverage:
	@COV_MAKE="$(MAKE) -f $(firstword $(MAKEFILE_LIST))" COV_BUILD=$(COV_BUILD) COV_JOBS=$(COV_JOBS) \
	  COV_TOP_JOBS=$(COV_TOP_JOBS) COV_VERILATOR="$(VERILATOR) $(COV_FLAGS)" \
	  COV_UNIT_FILES="$(COV_UNIT_FILES)" COV_TOP_FILES="$(COV_TOP_FILES)" TOP_CONFIG="$(TOP_CONFIG)" \
	  dv/cov/cov_run.sh --units "$(COV_UNIT_TESTS)" --tops "$(TOP_TESTS)"

# The report alone, from the data of the last make coverage
coverage-report:
	@python3 dv/cov/cov_report.py --build $(COV_BUILD)

# The coverage build of mw_top also depends on the coverage files
ifeq ($(TOP_BUILD),$(COV_BUILD)/top)
$(TOP_LIB): $(COV_TOP_FILES)
endif
