# mw_csr unit test: register map, table-write pulses, counters and time base
CSR_BUILD := build/csr
CSR_SOURCES := -Irtl/include -f rtl/common/common.f -f rtl/csr/csr.f dv/sva/mw_csr_chk.sv
# The checker samples rst_n in disable iff, which Verilator reports as a
# reset used both synchronously and asynchronously.
CSR_WAIVE := -Wno-SYNCASYNCNET
# The test preloads counters through the hierarchy.
CSR_FLAGS := --cc --exe --build --assert -Wall $(CSR_WAIVE) -j 4 --x-assign unique --x-initial unique \
  --public-flat-rw --top-module mw_csr

UNIT_TESTS += test-csr

.PHONY: test-csr
test-csr:
	@mkdir -p $(CSR_BUILD)
	$(VERILATOR) $(CSR_FLAGS) -Mdir $(CSR_BUILD)/obj -o test_csr \
	  $(CSR_SOURCES) $(CURDIR)/dv/unit/csr/test_csr.cpp > $(CSR_BUILD)/build.log 2>&1 || \
	  { cat $(CSR_BUILD)/build.log; echo "FAIL test-csr (build)"; exit 1; }
	timeout 300 $(CSR_BUILD)/obj/test_csr +verilator+rand+reset+2 +verilator+seed+7 || \
	  { echo "FAIL test-csr"; exit 1; }
