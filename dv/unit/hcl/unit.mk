# Header classifier: compiled rule tables against the reference classifier, full size
HCL_BUILD := build/hcl
HCL_SOURCES := -Irtl/include -f rtl/common/common.f -f rtl/hcl/hcl.f dv/sva/mw_common_chk.sv \
  dv/sva/mw_hcl_chk.sv dv/unit/hcl/hcl.vlt
# The checkers sample rst_n in disable iff, which Verilator reports as a
# reset used both synchronously and asynchronously.
HCL_FLAGS := --cc --exe --build --assert -Wall -Wno-SYNCASYNCNET -j 4 --x-assign unique \
  --x-initial unique --top-module mw_hcl

UNIT_TESTS += test-hcl

.PHONY: test-hcl
test-hcl:
	@mkdir -p $(HCL_BUILD)
	$(VERILATOR) $(HCL_FLAGS) -GGROUPS=16 -Mdir $(HCL_BUILD)/full -o test_hcl $(HCL_SOURCES) \
	  -CFLAGS "-O1 -std=c++17 -DGROUPS=16 -I$(CURDIR)/dv/model/ref" \
	  $(CURDIR)/dv/unit/hcl/test_hcl.cpp > $(HCL_BUILD)/full.log 2>&1 || \
	  { cat $(HCL_BUILD)/full.log; echo "FAIL test-hcl (build)"; exit 1; }
	timeout 900 $(HCL_BUILD)/full/test_hcl +verilator+rand+reset+2 +verilator+seed+5 || \
	  { echo "FAIL test-hcl"; exit 1; }
