# Anchor scanner: packet buffer model, Bloom images and H3 reference in C++
ANC_BUILD := build/anc
ANC_PARAMS ?= -GSLOTS=64 -GREPLICAS=32
# The bound checkers sample rst_n in disable iff, which Verilator reports as a
# synchronous use of an asynchronous reset. Include-file localparams are waived
# as in lint.
ANC_WAIVE := -Wno-SYNCASYNCNET -Wno-UNUSEDPARAM
# 288 Bloom RAMs: one RAM model (anc.vlt) and light C++ optimisation keep the
# build near a minute
ANC_CFLAGS := -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0"

UNIT_TESTS += test-anc

.PHONY: test-anc
test-anc:
	@mkdir -p $(ANC_BUILD)
	$(VERILATOR) --cc --exe --build --assert -Wall $(ANC_WAIVE) -j 4 $(ANC_CFLAGS) \
	  --x-assign unique --x-initial unique \
	  --top-module mw_anc $(ANC_PARAMS) -Mdir $(ANC_BUILD)/obj -o test_anc \
	  -Irtl/include dv/unit/anc/anc.vlt -f rtl/common/common.f -f rtl/anc/anc.f \
	  dv/sva/mw_common_chk.sv dv/sva/mw_anc_chk.sv \
	  $(CURDIR)/dv/unit/anc/test_anc.cpp > $(ANC_BUILD)/build.log 2>&1 || { tail -n 40 $(ANC_BUILD)/build.log; echo "FAIL test-anc: build"; exit 1; }
	MW_ROOT=$(CURDIR) timeout 360 $(ANC_BUILD)/obj/test_anc +verilator+rand+reset+2 +verilator+seed+7 +seed=1 || { echo "FAIL test-anc"; exit 1; }

# Four replicas: every beat takes 8 lookup cycles, so only the functional runs
UNIT_TESTS += test-anc-phased

.PHONY: test-anc-phased
test-anc-phased:
	@mkdir -p $(ANC_BUILD)/phased
	$(VERILATOR) --cc --exe --build --assert -Wall $(ANC_WAIVE) -j 4 $(ANC_CFLAGS) \
	  --x-assign unique --x-initial unique \
	  --top-module mw_anc -GSLOTS=64 -GREPLICAS=4 -Mdir $(ANC_BUILD)/phased/obj -o test_anc \
	  -Irtl/include dv/unit/anc/anc.vlt -f rtl/common/common.f -f rtl/anc/anc.f \
	  dv/sva/mw_common_chk.sv dv/sva/mw_anc_chk.sv \
	  $(CURDIR)/dv/unit/anc/test_anc.cpp > $(ANC_BUILD)/phased/build.log 2>&1 || { tail -n 40 $(ANC_BUILD)/phased/build.log; echo "FAIL test-anc-phased: build"; exit 1; }
	MW_ROOT=$(CURDIR) timeout 360 $(ANC_BUILD)/phased/obj/test_anc +verilator+rand+reset+2 +verilator+seed+9 +seed=2 +no_rate +short || { echo "FAIL test-anc-phased"; exit 1; }
