# mw_hif unit tests: alert ring against a host memory model, 256 and 2 writes in flight, mirror
# copies, and the irq pin
HIF_BUILD := build/hif
HIF_SOURCES := -Irtl/include -f rtl/common/common.f -f rtl/hif/hif.f dv/sva/mw_common_chk.sv \
  dv/sva/mw_hif_chk.sv
# The checkers sample rst_n in disable iff, which Verilator reports as a
# reset used both synchronously and asynchronously.
HIF_WAIVE := -Wno-SYNCASYNCNET
HIF_FLAGS := --cc --exe --build --assert -Wall $(HIF_WAIVE) -j 2 --x-assign unique --x-initial unique \
  --top-module mw_hif

UNIT_TESTS += test-hif

.PHONY: test-hif
test-hif:
	@mkdir -p $(HIF_BUILD)
	$(VERILATOR) $(HIF_FLAGS) -Mdir $(HIF_BUILD)/full -o test_hif \
	  $(HIF_SOURCES) $(CURDIR)/dv/unit/hif/test_hif.cpp > $(HIF_BUILD)/full.log 2>&1 || \
	  { cat $(HIF_BUILD)/full.log; echo "FAIL test-hif (build)"; exit 1; }
	$(VERILATOR) $(HIF_FLAGS) -GWRITES_MAX=2 -CFLAGS -DWRITES_MAX=2 -Mdir $(HIF_BUILD)/small -o test_hif \
	  $(HIF_SOURCES) $(CURDIR)/dv/unit/hif/test_hif.cpp > $(HIF_BUILD)/small.log 2>&1 || \
	  { cat $(HIF_BUILD)/small.log; echo "FAIL test-hif (build)"; exit 1; }
	$(VERILATOR) $(HIF_FLAGS) -Mdir $(HIF_BUILD)/mirror -o test_hif_mirror \
	  $(HIF_SOURCES) $(CURDIR)/dv/unit/hif/test_hif_mirror.cpp > $(HIF_BUILD)/mirror.log 2>&1 || \
	  { cat $(HIF_BUILD)/mirror.log; echo "FAIL test-hif (build)"; exit 1; }
	timeout 300 $(HIF_BUILD)/full/test_hif +verilator+rand+reset+2 +verilator+seed+3 || \
	  { echo "FAIL test-hif (256 writes in flight)"; exit 1; }
	timeout 300 $(HIF_BUILD)/small/test_hif +verilator+rand+reset+2 +verilator+seed+4 || \
	  { echo "FAIL test-hif (2 writes in flight)"; exit 1; }
	timeout 600 $(HIF_BUILD)/mirror/test_hif_mirror +verilator+rand+reset+2 +verilator+seed+5 || \
	  { echo "FAIL test-hif (mirror)"; exit 1; }

# The irq pin leaves mw_top from one flop, because an interrupt controller samples it in its
# own clock domain. Yosys reads the full design and flattens it.
UNIT_TESTS += test-hif-pin

.PHONY: test-hif-pin
test-hif-pin:
	@mkdir -p $(HIF_BUILD)
	@$(YOSYS) -q -l $(HIF_BUILD)/pin.log \
	  -p "read_slang -I $(INCLUDE_DIR) -f $(TOP_FILELIST) --top $(TOP); script dv/unit/hif/irq_pin.ys" \
	  > /dev/null 2>&1 || { grep -E "^ERROR" -A3 $(HIF_BUILD)/pin.log | head -n 20; \
	  echo "FAIL test-hif-pin: see $(HIF_BUILD)/pin.log"; exit 1; }
	@echo "PASS test-hif-pin"
