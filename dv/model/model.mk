# Reference model: directed tests, seeded traffic against planted contents, reassembly against tshark

MODEL_BUILD := build/model
MODEL_SOURCES := dv/model/model.cc dv/model/parse.cc dv/model/rules.cc dv/model/pcap.cc dv/model/content.cc
MODEL_HEADERS := dv/model/mw_model.h
MODEL_CXX ?= g++
MODEL_CXXFLAGS := -std=c++17 -O2 -Wall -Wextra -Werror
MODEL_PYTHON ?= python3
MODEL_SEEDS := 1 2 3
MODEL_RULES := $(MODEL_BUILD)/rules_full.txt

UNIT_TESTS += test-model test-model-reasm

# test targets may run in parallel, so shared outputs are renamed into place
$(MODEL_BUILD)/mw_model: $(MODEL_SOURCES) dv/model/mw_model_main.cc $(MODEL_HEADERS)
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -o $@.$$$$ $(MODEL_SOURCES) dv/model/mw_model_main.cc && mv -f $@.$$$$ $@

$(MODEL_BUILD)/model_test: $(MODEL_SOURCES) dv/model/model_test.cc $(MODEL_HEADERS)
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -o $@.$$$$ $(MODEL_SOURCES) dv/model/model_test.cc && mv -f $@.$$$$ $@

$(MODEL_RULES): dv/gen/ruleset.py dv/gen/mwrules.py
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_PYTHON) dv/gen/ruleset.py --seed 1 --out $@.$$$$ && mv -f $@.$$$$ $@

.PHONY: test-model test-model-reasm

test-model: $(MODEL_BUILD)/mw_model $(MODEL_BUILD)/model_test $(MODEL_RULES)
	@set -e; \
	$(MODEL_BUILD)/model_test; \
	for seed in $(MODEL_SEEDS); do \
	  pcap=$(MODEL_BUILD)/plan_$$seed.pcap; plan=$(MODEL_BUILD)/plan_$$seed.json; \
	  $(MODEL_PYTHON) dv/gen/traffic.py --seed $$seed --flows 40 --rules $(MODEL_RULES) --out $$pcap --plan $$plan; \
	  $(MODEL_BUILD)/mw_model run --quiet --rules $(MODEL_RULES) $$pcap; \
	  $(MODEL_BUILD)/mw_model run --quiet --fail-closed 0xffff --rules $(MODEL_RULES) $$pcap > /dev/null; \
	  $(MODEL_PYTHON) dv/model/check_plan.py --anchor-in-segment --model $(MODEL_BUILD)/mw_model --rules $(MODEL_RULES) --plan $$plan $$pcap; \
	  $(MODEL_PYTHON) dv/model/check_plan.py --chains --model $(MODEL_BUILD)/mw_model --rules $(MODEL_RULES) --plan $$plan $$pcap; \
	done && \
	$(MODEL_PYTHON) dv/gen/traffic.py --profile corner --seed 1 --rules $(MODEL_RULES) \
	  --out $(MODEL_BUILD)/corner.pcap --plan $(MODEL_BUILD)/corner.json && \
	$(MODEL_PYTHON) dv/model/check_plan.py --anchor-in-segment --model $(MODEL_BUILD)/mw_model --rules $(MODEL_RULES) \
	  --plan $(MODEL_BUILD)/corner.json $(MODEL_BUILD)/corner.pcap && \
	$(MODEL_PYTHON) dv/model/check_plan.py --chains --model $(MODEL_BUILD)/mw_model --rules $(MODEL_RULES) \
	  --plan $(MODEL_BUILD)/corner.json $(MODEL_BUILD)/corner.pcap \
	|| { echo "FAIL test-model"; exit 1; }; \
	echo "PASS test-model"

test-model-reasm: $(MODEL_BUILD)/mw_model
	@set -e; \
	command -v tshark > /dev/null || { echo "FAIL test-model-reasm: tshark is not installed"; exit 1; }; \
	pcaps=""; \
	for seed in $(MODEL_SEEDS); do \
	  pcap=$(MODEL_BUILD)/reasm_$$seed.pcap; \
	  $(MODEL_PYTHON) dv/gen/traffic.py --seed $$seed --flows 60 --out $$pcap; \
	  pcaps="$$pcaps $$pcap"; \
	done; \
	$(MODEL_PYTHON) dv/model/check_reasm.py --model $(MODEL_BUILD)/mw_model $$pcaps || { echo "FAIL test-model-reasm"; exit 1; }; \
	echo "PASS test-model-reasm"

UNIT_TESTS += test-model-content

$(MODEL_BUILD)/content_test: $(MODEL_SOURCES) dv/model/content_test.cc $(MODEL_HEADERS)
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -o $@.$$$$ $(MODEL_SOURCES) dv/model/content_test.cc && mv -f $@.$$$$ $@

.PHONY: test-model-content
test-model-content: $(MODEL_BUILD)/content_test
	@$(MODEL_BUILD)/content_test
