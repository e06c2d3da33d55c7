# Flow table fill runs for two candidate buckets and the stash, against one choice

TABLE_BUILD := build/table
TABLE_CXX ?= g++
TABLE_CXXFLAGS := -std=c++17 -O2 -Wall -Wextra -Werror

UNIT_TESTS += test-dr3

$(TABLE_BUILD)/table_run: dv/model/table/table_run.cc dv/model/ref/mw_ref_crc.h
	@mkdir -p $(TABLE_BUILD)
	$(TABLE_CXX) $(TABLE_CXXFLAGS) -o $@.$$$$ $< && mv -f $@.$$$$ $@

.PHONY: test-dr3
test-dr3: $(TABLE_BUILD)/table_run
	@timeout 60 $(TABLE_BUILD)/table_run || { echo "FAIL test-dr3"; exit 1; }

# 4M live flows replaced oldest first, 8M replacements, with stash flows moved back into ways
# and a resident relocated when both buckets and the stash are full, as mw_flw does; the runs
# without relocation and without move-back are printed for comparison
UNIT_TESTS += test-churn

.PHONY: test-churn
test-churn: $(TABLE_BUILD)/table_run
	@timeout 300 $(TABLE_BUILD)/table_run --churn 8388608 --compare || { echo "FAIL test-churn"; exit 1; }
