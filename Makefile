# Milkweed-DPI build, lint and test targets

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
VERIBLE_FORMAT ?= verible-verilog-format
TEST_JOBS ?= 2
TOP_TEST_JOBS ?= $(TEST_JOBS)

TOP := mw_top
TOP_FILELIST := rtl/mw_top.f
INCLUDE_DIR := rtl/include
INFRA_BUILD := build/infra

export TMPDIR := /tmp

UNIT_TESTS :=
TOP_TESTS :=

-include dv/unit/*/unit.mk
-include dv/top/top.mk
-include dv/model/ref/ref.mk
-include dv/model/model.mk
-include dv/model/table/table.mk
-include dv/model/bloom/bloom.mk
-include dv/mutants/mutants.mk
-include formal/mutants/mutants.mk
-include formal/props/props.mk
-include dv/cov/cov.mk
include syn/syn.mk

# The top-level testbench links every source the fragments listed, each object with the
# headers it includes
$(TOP_BIN): $(TOP_TB_OBJS)
-include $(TOP_TB_OBJS:.o=.d)

# The top-level model is rebuilt when its Verilator command changes, which the file dates
# alone do not show. The stamp is rewritten only when the command differs, and the job count
# is left out of it.
TOP_COMMAND := $(subst -j $(TOP_JOBS) , ,$(TOP_FLAGS)) $(TOP_CONFIG) $(TOP_TAPS)
ifneq ($(file <$(TOP_BUILD)/command),$(TOP_COMMAND))
$(shell mkdir -p $(TOP_BUILD))
$(file >$(TOP_BUILD)/command,$(TOP_COMMAND))
endif
$(TOP_LIB): $(TOP_BUILD)/command

.PHONY: all ci lint lint-verilator lint-slang test elab model format clean

all: lint test elab

# Lint of the shipped build, both tools in Verilog-2005 mode
lint: lint-verilator lint-slang

lint-verilator:
	$(VERILATOR) --lint-only -Wall +1364-2005ext+v -I$(INCLUDE_DIR) \
	  --top-module $(TOP) -f $(TOP_FILELIST)

lint-slang:
	$(SLANG) -q --std 1364-2005 -Werror -I $(INCLUDE_DIR) \
	  --top $(TOP) -f $(TOP_FILELIST)

# Every unit and top-level test, then a summary. Coverage builds write their data for
# make coverage-report (dv/cov/cov.mk).
test:
	@TEST_MAKE="$(MAKE) -f $(firstword $(MAKEFILE_LIST))" TEST_JOBS=$(TEST_JOBS) TOP_TEST_JOBS=$(TOP_TEST_JOBS) \
	  COV_DATA=$(if $(filter 1,$(COVERAGE)),$(COV_BUILD)/data) scripts/run_tests.sh $(UNIT_TESTS) $(TOP_TESTS)

# The CI targets side by side, as .ci/run runs them after its installs
ci:
	@scripts/ci.sh

elab:
	@mkdir -p $(INFRA_BUILD)
	@$(YOSYS) -q -l $(INFRA_BUILD)/elab.log \
	  -p "read_slang -I $(INCLUDE_DIR) -f $(TOP_FILELIST) --top $(TOP); script scripts/elab.ys" \
	  > /dev/null 2>&1 || { grep -E "^(ERROR|Warning)" -A3 $(INFRA_BUILD)/elab.log | head -n 60; \
	  echo "FAIL elab: see $(INFRA_BUILD)/elab.log"; exit 1; }
	@echo "PASS elab"

model:
	$(MAKE) -C formal/murphi

format:
	$(VERIBLE_FORMAT) --inplace $(shell find rtl dv/sva -name '*.v' -o -name '*.vh' -o -name '*.sv')

clean:
	rm -rf build
