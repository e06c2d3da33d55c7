# mw_flw unit test: reduced cache, handlers and park buffer
FLW_BUILD := build/flw
FLW_PARAMS := -GSLOTS=32 -GHANDLERS=8 -GPARK_ENTRIES=16 -GPENDING_EVICTS=8 -GSTASH_ENTRIES=4 -GMARK_HANDLERS=1
FLW_FORMAL := dv/sva/mw_formal_common_chk.sv dv/sva/mw_formal_flw_chk.sv

UNIT_TESTS += test-flw

.PHONY: test-flw
test-flw:
	@mkdir -p $(FLW_BUILD)
	$(VERILATOR) --cc --exe --build --assert -Wall -j 2 \
	  --x-assign unique --x-initial unique \
	  --top-module mw_flw $(FLW_PARAMS) -Mdir $(FLW_BUILD)/obj -o test_flw \
	  -Irtl/include -f rtl/common/common.f -f rtl/flw/flw.f dv/sva/mw_flw_chk.sv $(FLW_FORMAL) \
	  $(CURDIR)/dv/unit/flw/test_flw.cpp
	timeout 360 $(FLW_BUILD)/obj/test_flw +verilator+rand+reset+2 +verilator+seed+7 || { echo "FAIL test-flw"; exit 1; }

# FLUSH requests from mw_tro's side (cached, not cached, bucket of a miss, first cycle after
# reset), in their own build directory so that the two targets can run in parallel
UNIT_TESTS += test-flw-flush

.PHONY: test-flw-flush
test-flw-flush:
	@mkdir -p $(FLW_BUILD)
	$(VERILATOR) --cc --exe --build --assert -Wall -j 2 \
	  --x-assign unique --x-initial unique \
	  --top-module mw_flw $(FLW_PARAMS) -Mdir $(FLW_BUILD)/obj_flush -o test_flw_flush \
	  -Irtl/include -f rtl/common/common.f -f rtl/flw/flw.f dv/sva/mw_flw_chk.sv $(FLW_FORMAL) \
	  $(CURDIR)/dv/unit/flw/test_flw.cpp
	FLW_FLUSH=1 timeout 360 $(FLW_BUILD)/obj_flush/test_flw_flush +verilator+rand+reset+2 +verilator+seed+7 || { echo "FAIL test-flw-flush"; exit 1; }

# Relocation where the stash is full, in its own build directory like the FLUSH runs
UNIT_TESTS += test-flw-relocate

.PHONY: test-flw-relocate
test-flw-relocate:
	@mkdir -p $(FLW_BUILD)
	$(VERILATOR) --cc --exe --build --assert -Wall -j 2 \
	  --x-assign unique --x-initial unique \
	  --top-module mw_flw $(FLW_PARAMS) -Mdir $(FLW_BUILD)/obj_relocate -o test_flw_relocate \
	  -Irtl/include -f rtl/common/common.f -f rtl/flw/flw.f dv/sva/mw_flw_chk.sv $(FLW_FORMAL) \
	  $(CURDIR)/dv/unit/flw/test_flw.cpp
	FLW_RELOCATE=1 timeout 360 $(FLW_BUILD)/obj_relocate/test_flw_relocate +verilator+rand+reset+2 +verilator+seed+7 || { echo "FAIL test-flw-relocate"; exit 1; }

# Smoke runs at the default sizes; the build takes about two minutes, so this target is
# kept out of UNIT_TESTS and run by hand
.PHONY: test-flw-full
test-flw-full:
	@mkdir -p $(FLW_BUILD)
	$(VERILATOR) --cc --exe --build --assert -Wall -j 2 \
	  --x-assign unique --x-initial unique \
	  --top-module mw_flw -Mdir $(FLW_BUILD)/obj_full -o test_flw_full \
	  -CFLAGS "-DFLW_FULL_SIZE -DFLW_SLOTS=8192 -DFLW_STASH=256 -DFLW_PARK=256" \
	  -Irtl/include -f rtl/common/common.f -f rtl/flw/flw.f dv/sva/mw_flw_chk.sv $(FLW_FORMAL) \
	  $(CURDIR)/dv/unit/flw/test_flw.cpp
	timeout 900 $(FLW_BUILD)/obj_full/test_flw_full +verilator+rand+reset+2 +verilator+seed+7 || { echo "FAIL test-flw-full"; exit 1; }
