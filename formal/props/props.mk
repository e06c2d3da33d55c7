# Proofs of the common blocks, the packet buffer free list and the flow table, one SBY task
# each (formal/props/props.sby). A task that fails, errs or runs past its limit fails.
FORMAL_PROPS := fifo fifo_ram arb inflight pbf_walk pbf_free pbf_free_cover tro_drain tro_alloc flw_bucket \
  flw_park
FORMAL_PROPS_BUILD := build/formal/props
FORMAL_PROPS_LIMIT := 240

# What a pass of each task means
FORMAL_KIND_fifo := unbounded, abc pdr
FORMAL_KIND_fifo_ram := unbounded, abc pdr
FORMAL_KIND_arb := unbounded, abc pdr
FORMAL_KIND_inflight := unbounded, k-induction at depth 4
FORMAL_KIND_pbf_walk := unbounded, abc pdr
FORMAL_KIND_pbf_free := bounded, 20 cycles from reset
FORMAL_KIND_pbf_free_cover := cover reached within 20 cycles
FORMAL_KIND_tro_drain := unbounded, k-induction at depth 4
FORMAL_KIND_tro_alloc := unbounded, abc pdr
FORMAL_KIND_flw_bucket := unbounded, k-induction at depth 3
FORMAL_KIND_flw_park := bounded, 15 cycles from reset

.PHONY: formal $(addprefix formal-,$(FORMAL_PROPS))

formal: $(addprefix formal-,$(FORMAL_PROPS))
	@echo "PASS formal"

$(addprefix formal-,$(FORMAL_PROPS)): formal-%:
	@rm -rf $(FORMAL_PROPS_BUILD)/$*
	@mkdir -p $(FORMAL_PROPS_BUILD)
	@start=$$(date +%s); \
	cd formal/props && timeout $(FORMAL_PROPS_LIMIT) sby -f props.sby -d $(CURDIR)/$(FORMAL_PROPS_BUILD)/$* $* \
	  > $(CURDIR)/$(FORMAL_PROPS_BUILD)/$*.log 2>&1; rc=$$?; \
	secs=$$(( $$(date +%s) - start )); \
	if [ $$rc -eq 124 ]; then echo "FAIL formal-$* ran past $(FORMAL_PROPS_LIMIT) s"; exit 1; fi; \
	if [ $$rc -ne 0 ] || ! grep -q "DONE (PASS, rc=0)" $(CURDIR)/$(FORMAL_PROPS_BUILD)/$*.log; then \
	  grep -E "Assert failed|Unreached|ERROR|DONE" $(CURDIR)/$(FORMAL_PROPS_BUILD)/$*.log | tail -n 8; \
	  echo "FAIL formal-$*: see $(FORMAL_PROPS_BUILD)/$*.log"; exit 1; fi; \
	echo "PASS formal-$* ($(FORMAL_KIND_$*), $$secs s)"
