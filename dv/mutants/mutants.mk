# Mutant runs: every row of the mutant table, or the rows of the units listed in ci_units.txt
MUTANT_JOBS ?= 4

.PHONY: mutants mutants-ci

mutants:
	@scripts/mutants/run.sh --jobs $(MUTANT_JOBS)

# An empty list runs nothing and says so
mutants-ci:
	@units="$$(sed -e 's/#.*//' dv/mutants/ci_units.txt | xargs)"; \
	if [ -z "$$units" ]; then \
	  echo "mutants-ci: no unit listed in dv/mutants/ci_units.txt, no mutant run"; \
	else \
	  scripts/mutants/run.sh --jobs $(MUTANT_JOBS) --units "$$units"; \
	fi
