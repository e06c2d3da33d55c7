# mw_tro unit test: TCP segment sequences against the test's TCP model, 16 slots then full size
TRO_BUILD := build/tro
TRO_SOURCES := -Irtl/include -f rtl/common/common.f -f rtl/tro/tro.f dv/sva/mw_common_chk.sv \
  dv/sva/mw_tro_chk.sv dv/sva/mw_formal_common_chk.sv dv/sva/mw_formal_tro_chk.sv
# The checkers sample rst_n in disable iff, which Verilator reports as a
# reset used both synchronously and asynchronously.
TRO_WAIVE := -Wno-SYNCASYNCNET
TRO_FLAGS := --cc --exe --build --assert -Wall $(TRO_WAIVE) -j 2 --x-assign unique --x-initial unique \
  --top-module mw_tro -GHOLD=0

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
	timeout 300 $(TRO_BUILD)/small/test_tro +verilator+rand+reset+2 +verilator+seed+5 || \
	  { echo "FAIL test-tro (16 slots)"; exit 1; }
	timeout 300 $(TRO_BUILD)/full/test_tro +verilator+rand+reset+2 +verilator+seed+6 || \
	  { echo "FAIL test-tro (full size)"; exit 1; }

# Held segments, drains and re-injection against hand-worked cases
UNIT_TESTS += test-tro-hold

.PHONY: test-tro-hold
test-tro-hold:
	@mkdir -p $(TRO_BUILD)
	$(VERILATOR) $(subst -GHOLD=0,,$(TRO_FLAGS)) -GHOLD=1 -GSLOTS=16 -GHELD_FLOWS=2 -Mdir $(TRO_BUILD)/hold \
	  -o test_hold $(TRO_SOURCES) $(CURDIR)/dv/unit/tro/test_hold.cpp > $(TRO_BUILD)/hold.log 2>&1 || \
	  { cat $(TRO_BUILD)/hold.log; echo "FAIL test-tro-hold (build)"; exit 1; }
	$(VERILATOR) $(subst -GHOLD=0,,$(TRO_FLAGS)) -GHOLD=1 -GSLOTS=16 -GHELD_FLOWS=64 -CFLAGS -DHELD_FLOWS=64 \
	  -Mdir $(TRO_BUILD)/hold_random -o test_hold $(TRO_SOURCES) $(CURDIR)/dv/unit/tro/test_hold.cpp \
	  > $(TRO_BUILD)/hold_random.log 2>&1 || \
	  { cat $(TRO_BUILD)/hold_random.log; echo "FAIL test-tro-hold (build)"; exit 1; }
	timeout 300 $(TRO_BUILD)/hold/test_hold +verilator+rand+reset+2 +verilator+seed+8 || \
	  { echo "FAIL test-tro-hold (directed)"; exit 1; }
	timeout 600 $(TRO_BUILD)/hold_random/test_hold +verilator+rand+reset+2 +verilator+seed+9 || \
	  { echo "FAIL test-tro-hold (random)"; exit 1; }

# ST_TRO_COPY on the copy of a split frame, against hand-worked cases
UNIT_TESTS += test-tro-copy

.PHONY: test-tro-copy
test-tro-copy:
	@mkdir -p $(TRO_BUILD)
	$(VERILATOR) $(subst -GHOLD=0,,$(TRO_FLAGS)) -GHOLD=1 -GSLOTS=16 -GHELD_FLOWS=64 -Mdir $(TRO_BUILD)/copy \
	  -o test_copy $(TRO_SOURCES) $(CURDIR)/dv/unit/tro/test_copy.cpp > $(TRO_BUILD)/copy.log 2>&1 || \
	  { cat $(TRO_BUILD)/copy.log; echo "FAIL test-tro-copy (build)"; exit 1; }
	timeout 300 $(TRO_BUILD)/copy/test_copy +verilator+rand+reset+2 +verilator+seed+10 || \
	  { echo "FAIL test-tro-copy"; exit 1; }
