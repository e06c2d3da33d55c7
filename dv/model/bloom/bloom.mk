# Model estimate of false candidates a cycle with 16,384 strings loaded

BLOOM_BUILD := build/bloom
BLOOM_CXX ?= g++
BLOOM_CXXFLAGS := -std=c++17 -O2 -Wall -Wextra -Werror
BLOOM_PYTHON ?= python3
BLOOM_RULES := $(BLOOM_BUILD)/rules.txt
BLOOM_H3 := rtl/anc/mw_anc_h3.vh

UNIT_TESTS += test-dr13-model

BLOOM_HEADERS := dv/model/ref/mw_ref_bloom.h dv/model/ref/mw_ref_search.h

$(BLOOM_BUILD)/false_candidates: dv/model/bloom/false_candidates.cc $(BLOOM_HEADERS)
	@mkdir -p $(BLOOM_BUILD)
	$(BLOOM_CXX) $(BLOOM_CXXFLAGS) -o $@.$$$$ $< && mv -f $@.$$$$ $@

$(BLOOM_RULES): dv/gen/ruleset.py dv/gen/mwrules.py
	@mkdir -p $(BLOOM_BUILD)
	$(BLOOM_PYTHON) dv/gen/ruleset.py --seed 1 --contents 16384 --out $@.$$$$ && mv -f $@.$$$$ $@

.PHONY: test-dr13-model
test-dr13-model: $(BLOOM_BUILD)/false_candidates $(BLOOM_RULES)
	@timeout 60 $(BLOOM_BUILD)/false_candidates $(BLOOM_RULES) $(BLOOM_H3) 1048576 1 || \
	  { echo "FAIL test-dr13-model"; exit 1; }
