# Packet buffer: writer, four readers and two release ports, full size and 64 cells
PBF_BUILD := build/pbf
PBF_SOURCES := -Irtl/include -f rtl/common/common.f -f rtl/pbf/pbf.f dv/sva/mw_common_chk.sv \
  dv/sva/mw_pbf_chk.sv dv/sva/mw_formal_common_chk.sv dv/sva/mw_formal_pbf_chk.sv
# The checkers sample rst_n in disable iff, which Verilator reports as a
# reset used both synchronously and asynchronously.
PBF_WAIVE := -Wno-SYNCASYNCNET

# Registers and RAMs start from random values, seeded
PBF_RANDOM_INIT := --x-assign unique --x-initial unique
PBF_RUN_ARGS := +verilator+rand+reset+2 +verilator+seed+11

UNIT_TESTS += test-pbf

.PHONY: test-pbf
test-pbf:
	@mkdir -p $(PBF_BUILD)
	$(VERILATOR) --cc --exe --build --assert -Wall $(PBF_WAIVE) -j 4 -O2 $(PBF_RANDOM_INIT) \
	  --top-module mw_pbf -Mdir $(PBF_BUILD)/full -o test_pbf \
	  $(PBF_SOURCES) $(CURDIR)/dv/unit/pbf/test_pbf.cpp > $(PBF_BUILD)/full.log 2>&1 || \
	  { cat $(PBF_BUILD)/full.log; echo "FAIL test-pbf (build)"; exit 1; }
	$(VERILATOR) --cc --exe --build --assert -Wall $(PBF_WAIVE) -j 4 -O2 $(PBF_RANDOM_INIT) \
	  --top-module mw_pbf -Mdir $(PBF_BUILD)/small -o test_pbf -GCELLS=64 -CFLAGS -DCELLS=64 \
	  $(PBF_SOURCES) $(CURDIR)/dv/unit/pbf/test_pbf.cpp > $(PBF_BUILD)/small.log 2>&1 || \
	  { cat $(PBF_BUILD)/small.log; echo "FAIL test-pbf (build)"; exit 1; }
	timeout 300 $(PBF_BUILD)/small/test_pbf $(PBF_RUN_ARGS) || { echo "FAIL test-pbf (64 cells)"; exit 1; }
	timeout 300 $(PBF_BUILD)/full/test_pbf $(PBF_RUN_ARGS) || { echo "FAIL test-pbf (full size)"; exit 1; }
