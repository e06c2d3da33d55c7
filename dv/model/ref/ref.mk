# Reference functions for the unit testbenches: self-tests of the headers in dv/model/ref
REF_BUILD := build/ref
REF_CXX ?= g++
REF_CXXFLAGS := -std=c++17 -O2 -Wall -Wextra -pedantic -Werror
REF_HEADERS := $(wildcard dv/model/ref/*.h)
REF_SELF_TESTS := headers crc parse hcl search bloom rule

UNIT_TESTS += test-ref

.PHONY: test-ref
test-ref: $(addprefix $(REF_BUILD)/test_,$(REF_SELF_TESTS))
	@status=0; \
	for name in $(REF_SELF_TESTS); do \
	  timeout 60 $(REF_BUILD)/test_$$name $(REF_BUILD) || status=1; \
	done; \
	if [ $$status -eq 0 ]; then echo "PASS test-ref"; else echo "FAIL test-ref"; exit 1; fi

$(REF_BUILD)/test_%: dv/model/ref/test/test_%.cc dv/model/ref/test/ref_check.h $(REF_HEADERS)
	@mkdir -p $(REF_BUILD)
	$(REF_CXX) $(REF_CXXFLAGS) -o $@ $<
