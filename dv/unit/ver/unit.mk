# Exact verifier: own table compiler, brute-force expected matches
VER_BUILD := build/ver

UNIT_TESTS += test-ver

.PHONY: test-ver
# The checker's disable iff samples rst_n on the clock, which Verilator
# reports as SYNCASYNCNET against the design's asynchronous reset.
test-ver:
	@mkdir -p $(VER_BUILD)
	$(VERILATOR) --cc --exe --build --assert -Wall -Wno-SYNCASYNCNET -j 4 \
	  --top-module mw_ver -Mdir $(VER_BUILD)/obj -o test_ver \
	  -Irtl/include -f rtl/common/common.f -f rtl/ver/ver.f dv/sva/mw_ver_chk.sv \
	  -CFLAGS "-O1 -std=c++17 -I$(CURDIR)/dv/model/ref" \
	  $(CURDIR)/dv/unit/ver/test_ver.cpp
	timeout 900 $(VER_BUILD)/obj/test_ver +seed=1 || { echo "FAIL test-ver"; exit 1; }
	timeout 900 $(VER_BUILD)/obj/test_ver +seed=2 || { echo "FAIL test-ver"; exit 1; }
	timeout 900 $(VER_BUILD)/obj/test_ver +seed=3 || { echo "FAIL test-ver"; exit 1; }
	timeout 900 $(VER_BUILD)/obj/test_ver +seed=11 || { echo "FAIL test-ver"; exit 1; }
	timeout 900 $(VER_BUILD)/obj/test_ver +seed=1 +fullset || { echo "FAIL test-ver"; exit 1; }
	@echo "PASS test-ver"
