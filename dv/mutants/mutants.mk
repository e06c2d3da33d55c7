# Mutant runs: every row of the mutant table, or the rows of the units listed in ci_units.txt
MUTANT_JOBS ?= 4
# A make test log folder whose passing unit tests stand in for the baselines
MUTANT_BASELINE ?=

MUTANT_RUN = scripts/mutants/run.sh --jobs $(MUTANT_JOBS) $(if $(MUTANT_BASELINE),--baseline-from $(MUTANT_BASELINE))

.PHONY: mutants mutants-ci

mutants:
	@$(MUTANT_RUN)

# An empty list runs nothing and says so
mutants-ci:
	@units="$$(sed -e 's/#.*//' dv/mutants/ci_units.txt | xargs)"; \
	if [ -z "$$units" ]; then \
	  echo "mutants-ci: no unit listed in dv/mutants/ci_units.txt, no mutant run"; \
	else \
	  $(MUTANT_RUN) --units "$$units"; \
	fi

# The table against the RTL, the waivers and the proofs, without a run
.PHONY: mutants-table
mutants-table:
	@python3 dv/mutants/check_table.py
