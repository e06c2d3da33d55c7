# mw_tro unit test: TCP segment sequences against the test's TCP model, 16 slots then full size
TRO_BUILD := build/tro
TRO_SOURCES := -Irtl/include -f rtl/common/common.f -f rtl/tro/tro.f dv/sva/mw_common_chk.sv \
  dv/sva/mw_tro_chk.sv
# The checkers sample rst_n in disable iff, which Verilator reports as a
# reset used both synchronously and asynchronously.
TRO_WAIVE := -Wno-SYNCASYNCNET
TRO_FLAGS := --cc --exe --build --assert -Wall $(TRO_WAIVE) -j 4 --x-assign unique --x-initial unique \
  --top-module mw_tro

UNIT_TESTS += test-tro

.PHONY: test-tro
test-tro:
	@mkdir -p $(TRO_BUILD)
	$(VERILATOR) $(TRO_FLAGS) -GSLOTS=16 -CFLAGS -DSLOTS=16 -Mdir $(TRO_BUILD)/small -o test_tro \
	  $(TRO_SOURCES) $(CURDIR)/dv/unit/tro/test_tro.cpp > $(TRO_BUILD)/small.log 2>&1 || \
	  { cat $(TRO_BUILD)/small.log; echo "FAIL test-tro (build)"; exit 1; }
	$(VERILATOR) $(TRO_FLAGS) -CFLAGS -DSLOTS=8192 -Mdir $(TRO_BUILD)/full -o test_tro \
	  $(TRO_SOURCES) $(CURDIR)/dv/unit/tro/test_tro.cpp > $(TRO_BUILD)/full.log 2>&1 || \
	  { cat $(TRO_BUILD)/full.log; echo "FAIL test-tro (build)"; exit 1; }
	timeout 100 $(TRO_BUILD)/small/test_tro +verilator+rand+reset+2 +verilator+seed+5 || \
	  { echo "FAIL test-tro (16 slots)"; exit 1; }
	timeout 100 $(TRO_BUILD)/full/test_tro +verilator+rand+reset+2 +verilator+seed+6 || \
	  { echo "FAIL test-tro (full size)"; exit 1; }
