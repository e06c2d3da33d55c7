# DRAM port: clients with credits against a reordering AXI slave
MEM_BUILD := build/mem
MEM_SOURCES := -Irtl/include -f rtl/common/common.f -f rtl/mem/mem.f dv/sva/mw_common_chk.sv \
  dv/sva/mw_mem_chk.sv
MEM_SMALL := -GWRITES_MAX=4 -GFLW_RBUF_BEATS=8 -GTRO_RBUF_BEATS=20 -GRUL_RBUF_BEATS=16 \
  -CFLAGS "-DWRITES_MAX=4 -DRBUF_FLW=8 -DRBUF_TRO=20 -DRBUF_RUL=16"

# The checkers sample rst_n in disable iff, which Verilator reports as a
# reset used both synchronously and asynchronously.
MEM_WAIVE := -Wno-SYNCASYNCNET

# Registers and RAMs start from random values, seeded
MEM_RANDOM_INIT := --x-assign unique --x-initial unique
MEM_RUN_ARGS := +verilator+rand+reset+2 +verilator+seed+11

UNIT_TESTS += test-mem

.PHONY: test-mem
test-mem:
	@mkdir -p $(MEM_BUILD)
	$(VERILATOR) --cc --exe --build --assert -Wall $(MEM_WAIVE) -j 4 -O2 $(MEM_RANDOM_INIT) \
	  --top-module mw_mem -Mdir $(MEM_BUILD)/full -o test_mem \
	  $(MEM_SOURCES) $(CURDIR)/dv/unit/mem/test_mem.cpp > $(MEM_BUILD)/full.log 2>&1 || \
	  { cat $(MEM_BUILD)/full.log; echo "FAIL test-mem (build)"; exit 1; }
	$(VERILATOR) --cc --exe --build --assert -Wall $(MEM_WAIVE) -j 4 -O2 $(MEM_RANDOM_INIT) \
	  --top-module mw_mem -Mdir $(MEM_BUILD)/small -o test_mem $(MEM_SMALL) \
	  $(MEM_SOURCES) $(CURDIR)/dv/unit/mem/test_mem.cpp > $(MEM_BUILD)/small.log 2>&1 || \
	  { cat $(MEM_BUILD)/small.log; echo "FAIL test-mem (build)"; exit 1; }
	timeout 300 $(MEM_BUILD)/full/test_mem $(MEM_RUN_ARGS) || { echo "FAIL test-mem (full size)"; exit 1; }
	timeout 300 $(MEM_BUILD)/small/test_mem $(MEM_RUN_ARGS) || { echo "FAIL test-mem (small tables)"; exit 1; }
