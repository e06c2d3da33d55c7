# Equivalence proofs of surviving mutant rows: the gold fragment against the
# same fragment with the row applied, proved by SBY
FORMAL_MUTANT_ROWS := 8 15 22 33
FORMAL_MUTANT_BUILD := build/formal/mutants
# Row 8's k-induction task does not close at depth 4, so only its pdr task is the proof.
FORMAL_MUTANT_TASKS_8 := pdr

.PHONY: formal-mutants $(addprefix formal-mutant-,$(FORMAL_MUTANT_ROWS))

formal-mutants: $(addprefix formal-mutant-,$(FORMAL_MUTANT_ROWS))

$(addprefix formal-mutant-,$(FORMAL_MUTANT_ROWS)): formal-mutant-%:
	@rm -rf $(FORMAL_MUTANT_BUILD)/row$*
	@mkdir -p $(FORMAL_MUTANT_BUILD)/row$*
	@cp formal/mutants/row$*/frag_gold.v formal/mutants/row$*/frag_miter.sv \
	  formal/mutants/row$*/frag.sby $(FORMAL_MUTANT_BUILD)/row$*/
	@python3 scripts/mutants/frag_gate.py dv/mutants/table.tsv $* formal/mutants/row$*/frag_gold.v \
	  > $(FORMAL_MUTANT_BUILD)/row$*/frag_gate.v
	@cd $(FORMAL_MUTANT_BUILD)/row$* && sby -f frag.sby $(FORMAL_MUTANT_TASKS_$*) > sby.log 2>&1 || \
	  { grep -E "DONE|FAIL|ERROR|Assert" sby.log | tail -n 20; \
	  echo "FAIL formal-mutant-$*: see $(FORMAL_MUTANT_BUILD)/row$*/sby.log"; exit 1; }
	@grep -E "summary: (engine|successful)|DONE" $(FORMAL_MUTANT_BUILD)/row$*/sby.log | tail -n 4
	@echo "PASS formal-mutant-$*"
