# mw_vdt unit test: verdicts, egress, alerts and evictions, 16 slots then full size
VDT_BUILD := build/vdt
VDT_SOURCES := -Irtl/include -f rtl/common/common.f -f rtl/vdt/vdt.f dv/sva/mw_common_chk.sv \
  dv/sva/mw_vdt_chk.sv
# The checkers sample rst_n in disable iff, which Verilator reports as a
# reset used both synchronously and asynchronously.
VDT_WAIVE := -Wno-SYNCASYNCNET
VDT_FLAGS := --cc --exe --build --assert -Wall $(VDT_WAIVE) -j 4 --x-assign unique --x-initial unique \
  --top-module mw_vdt

UNIT_TESTS += test-vdt

.PHONY: test-vdt
test-vdt:
	@mkdir -p $(VDT_BUILD)
	$(VERILATOR) $(VDT_FLAGS) -GSLOTS=16 -CFLAGS -DSLOTS=16 -Mdir $(VDT_BUILD)/small -o test_vdt \
	  $(VDT_SOURCES) $(CURDIR)/dv/unit/vdt/test_vdt.cpp > $(VDT_BUILD)/small.log 2>&1 || \
	  { cat $(VDT_BUILD)/small.log; echo "FAIL test-vdt (build)"; exit 1; }
	$(VERILATOR) $(VDT_FLAGS) -CFLAGS -DSLOTS=8192 -Mdir $(VDT_BUILD)/full -o test_vdt \
	  $(VDT_SOURCES) $(CURDIR)/dv/unit/vdt/test_vdt.cpp > $(VDT_BUILD)/full.log 2>&1 || \
	  { cat $(VDT_BUILD)/full.log; echo "FAIL test-vdt (build)"; exit 1; }
	timeout 300 $(VDT_BUILD)/small/test_vdt +verilator+rand+reset+2 +verilator+seed+5 || \
	  { echo "FAIL test-vdt (16 slots)"; exit 1; }
	timeout 300 $(VDT_BUILD)/full/test_vdt +verilator+rand+reset+2 +verilator+seed+6 || \
	  { echo "FAIL test-vdt (full size)"; exit 1; }
