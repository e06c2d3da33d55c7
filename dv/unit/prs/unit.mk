# Parser unit test
PRS_BUILD := build/prs

UNIT_TESTS += test-prs

.PHONY: test-prs
test-prs:
	@mkdir -p $(PRS_BUILD)
	$(VERILATOR) --cc --exe --build --assert -Wall -j 4 \
	  --x-assign unique --x-initial unique \
	  --top-module mw_prs_tb -Mdir $(PRS_BUILD)/obj -o test_prs \
	  -CFLAGS -O1 -CFLAGS -I$(CURDIR)/dv/model/ref \
	  -Irtl/include -f rtl/common/common.f -f rtl/prs/prs.f \
	  dv/sva/mw_common_chk.sv dv/sva/mw_prs_chk.sv \
	  dv/unit/prs/mw_prs_tb.sv $(CURDIR)/dv/unit/prs/test_prs.cpp
	timeout 360 $(PRS_BUILD)/obj/test_prs +verilator+rand+reset+2 +verilator+seed+7 || { echo "FAIL test-prs"; exit 1; }
