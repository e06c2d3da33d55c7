# Line and branch coverage of the RTL over the tests of make test
#
# With COVERAGE=1 (the default) make test builds every Verilator test with coverage, and each
# run writes its data to build/cov/data/<target>. make coverage-report merges that data, so
# one build serves both the tests and the report.

COVERAGE ?= 1
COV_BUILD := build/cov
COV_FLAGS := --coverage-line --coverage-user
COV_CHECKERS := dv/sva/mw_cover_chk.sv dv/cov/mw_cover_unit_chk.sv
COV_UNIT_FILES := dv/cov/mw_cov_dump.sv dv/cov/mw_cov_unit_bind.sv $(COV_CHECKERS)
# With line coverage on, Verilator reports the node chain of mw_ver_pick as a combinational
# loop (UNOPTFLAT), which stops the test-ver build under -Wall. The plain build of the same
# file has no such warning, so only the coverage builds waive it, and make lint still checks.
COV_UNIT_WAIVERS := -Wno-UNOPTFLAT
COV_TOP_FILES := dv/cov/mw_cov_dump.sv dv/cov/mw_cov_top_bind.sv dv/cov/mw_cover_unit_chk.sv

# Unit tests with a testbench in dv/unit, then the top-level tests. test-hif-pin checks the
# synthesized structure in Yosys and simulates nothing, so it writes no coverage data.
COV_STRUCTURE_TESTS := test-hif-pin
COV_UNIT_TESTS = $(filter-out $(COV_STRUCTURE_TESTS),$(foreach test,$(UNIT_TESTS),$(if $(wildcard dv/unit/$(word 2,$(subst -, ,$(test)))/unit.mk),$(test))))

ifeq ($(COVERAGE),1)
# The unit fragments call $(VERILATOR) themselves, so their targets get a Verilator command
# with the coverage options and files. The top-level build takes them in its own flags, which
# its command stamp follows.
$(foreach test,$(COV_UNIT_TESTS),$(eval $(test): VERILATOR := $(VERILATOR) $(COV_FLAGS) $(COV_UNIT_WAIVERS) $(COV_UNIT_FILES)))
TOP_FLAGS += $(COV_FLAGS)
TOP_TAPS += $(COV_TOP_FILES)
$(TOP_LIB): $(COV_TOP_FILES)

# The counters slow a top-level run down about threefold. test-top-reset-paths, 112 s of CPU
# time without them, reached its 300 s wall-clock limit at cycle 685,056 alone on a core, so
# the shared run commands get three times their limits.
TOP_RUN := $(subst timeout 330 ,timeout 990 ,$(subst --seconds 300,--seconds 900,$(TOP_RUN)))
TOP_FLOW_RUN := $(subst timeout 330 ,timeout 990 ,$(subst --seconds 300,--seconds 900,$(TOP_FLOW_RUN)))
TOP_SMALL_RUN := $(subst timeout 330 ,timeout 990 ,$(subst --seconds 300,--seconds 900,$(TOP_SMALL_RUN)))
endif

.PHONY: coverage coverage-report

# make test, then the report on its data, which also names a failed test
coverage:
	@status=0; $(MAKE) --no-print-directory test COVERAGE=1 || status=1; \
	  $(MAKE) --no-print-directory coverage-report || status=1; exit $$status

coverage-report:
	@python3 dv/cov/cov_report.py --build $(COV_BUILD) --logs build/infra/test_logs \
	  --verilator-tests "$(COV_UNIT_TESTS) $(TOP_TESTS)" $(UNIT_TESTS) $(TOP_TESTS)
