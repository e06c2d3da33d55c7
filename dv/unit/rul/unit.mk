# Rule processor: reference rule evaluation, DRAM responder for set write-back
RUL_BUILD := build/rul
RUL_PARAMS := -GSLOTS=16 -GHANDLERS=8 -GCONTENTS=256 -GRULES=1024 -GLISTS=512 -GMOD_BLOCKS=256 -GBUCKETS=256 -GGROUPS=256

UNIT_TESTS += test-rul

.PHONY: test-rul
# The checker's disable iff samples rst_n on the clock, which Verilator
# reports as SYNCASYNCNET against the design's asynchronous reset.
test-rul:
	@mkdir -p $(RUL_BUILD)
	$(VERILATOR) --cc --exe --build --assert -Wall -Wno-SYNCASYNCNET -j 4 \
	  --x-assign unique --x-initial unique \
	  --top-module mw_rul $(RUL_PARAMS) -Mdir $(RUL_BUILD)/obj -o test_rul \
	  -Irtl/include -f rtl/common/common.f -f rtl/rul/rul.f dv/sva/mw_rul_chk.sv \
	  -CFLAGS "-O1 -std=c++17 -I$(CURDIR)/dv/model/ref -I$(CURDIR)/dv/top/compile" \
	  $(CURDIR)/dv/unit/rul/test_rul.cpp $(CURDIR)/dv/top/compile/mw_compile.cc \
	  $(addprefix $(CURDIR)/dv/model/,model.cc flow.cc parse.cc rules.cc pcap.cc content.cc)
	timeout 360 $(RUL_BUILD)/obj/test_rul +verilator+rand+reset+2 +verilator+seed+13 || { echo "FAIL test-rul"; exit 1; }
