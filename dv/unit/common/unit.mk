# Common blocks: FIFOs, skid, arbiter, CRC, encoder, RAM models
COMMON_BUILD := build/common

UNIT_TESTS += test-common

.PHONY: test-common
test-common:
	@mkdir -p $(COMMON_BUILD)
	$(VERILATOR) --cc --exe --build --assert -Wall -j 4 \
	  --x-assign unique --x-initial unique \
	  --top-module mw_common_tb -Mdir $(COMMON_BUILD)/obj -o test_common \
	  -Irtl/include -f rtl/common/common.f dv/sva/mw_common_chk.sv dv/sva/mw_formal_common_chk.sv \
	  dv/unit/common/mw_common_tb.sv $(CURDIR)/dv/unit/common/test_common.cpp
	timeout 360 $(COMMON_BUILD)/obj/test_common +verilator+rand+reset+2 +verilator+seed+11 || { echo "FAIL test-common"; exit 1; }
