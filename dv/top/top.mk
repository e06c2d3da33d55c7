# Top-level tests: one Verilator build of mw_top, then one run per target

TOP_BUILD := build/top
TOP_OBJ := $(TOP_BUILD)/obj
TOP_LIB := $(TOP_OBJ)/Vmw_top__ALL.a
TOP_BIN := $(TOP_BUILD)/test_top
TOP_PYTHON ?= python3
TOP_CXX ?= g++
TOP_CXX_SOURCES := dv/top/top_test.cc dv/top/bench.cc dv/top/compile/mw_compile.cc dv/model/model.cc dv/model/flow.cc \
  dv/model/parse.cc dv/model/rules.cc dv/model/pcap.cc dv/model/content.cc dv/top/tap.cc dv/top/test_content.cc
TOP_TAPS := dv/top/mw_content_tap.sv
TOP_CONFIG := dv/top/stats.vlt
TOP_RTL := $(wildcard rtl/*.f rtl/*/*.f rtl/*/*.v rtl/*/*.vh rtl/include/*.vh dv/sva/*.sv dv/top/*.sv dv/top/*.vlt)
TOP_HEADERS := $(wildcard dv/top/*.h dv/top/compile/*.h dv/model/*.h dv/model/ref/*.h)
# The checkers sample rst_n in disable iff, which Verilator reports as a reset used both
# synchronously and asynchronously. Warnings of units still in progress must not stop the build.
# The model's fast code is compiled at -O1 instead of Verilator's -Os, because it compiles in
# two thirds of the CPU time and runs faster too.
TOP_JOBS ?= 8
TOP_FLAGS := --cc --build --assert -Wall -Wno-fatal -Wno-SYNCASYNCNET -j $(TOP_JOBS) --x-assign unique \
  --x-initial unique --top-module mw_top -Irtl/include -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_FAST=-O1
TOP_VROOT = $(shell $(VERILATOR) --getenv VERILATOR_ROOT)
TOP_RUN := timeout 330 $(TOP_BIN) +verilator+rand+reset+2 --seconds 300
TOP_SMOKE_RULES := $(TOP_BUILD)/smoke_rules.txt
TOP_SMOKE_PCAP := $(TOP_BUILD)/smoke40.pcap
TOP_FULL_RULES := $(TOP_BUILD)/full_rules.txt
TOP_CORNER_RULES := $(TOP_BUILD)/corner_rules.txt
TOP_CORNER_PCAP := $(TOP_BUILD)/corner.pcap
TOP_MIX_PCAP := $(TOP_BUILD)/mix.pcap

TOP_TESTS += test-top-smoke test-top-corner test-top-mix test-top-ring test-top-evict test-top-dramerr \
  test-top-linerate-norules test-top-latency-norules test-top-reset test-top-false

.PHONY: top-build top-compile test-top-smoke test-top-corner test-top-mix test-top-ring test-top-evict \
  test-top-dramerr test-top-linerate test-top-latency test-top-linerate-norules test-top-latency-norules \
  test-top-reset test-top-false

# parallel test targets share one build, so it is taken under a lock. The design is built
# as a library, so a change of the testbench alone does not rebuild it. The testbench objects
# compile side by side once the library is done; the Makefile adds them to the link after
# every fragment has added its sources.
top-build:
	@mkdir -p $(TOP_BUILD)
	@flock $(TOP_BUILD)/.lock $(MAKE) --no-print-directory -j $(TOP_JOBS) $(TOP_BIN)

$(TOP_LIB): $(TOP_RTL)
	@mkdir -p $(TOP_BUILD)
	@$(VERILATOR) $(TOP_FLAGS) -Mdir $(TOP_OBJ) $(TOP_CONFIG) -f rtl/mw_top.f dv/sva/*.sv $(TOP_TAPS) > $(TOP_BUILD)/build.log 2>&1 || \
	  { grep -E "%Error" -A4 $(TOP_BUILD)/build.log | head -n 40; echo "FAIL top-build: see $(TOP_BUILD)/build.log"; exit 1; }

TOP_TB := $(TOP_BUILD)/tb
TOP_TB_OBJS = $(patsubst %.cc,$(TOP_TB)/%.o,$(TOP_CXX_SOURCES))

$(TOP_TB)/%.o: %.cc $(TOP_LIB) $(TOP_HEADERS)
	@mkdir -p $(dir $@)
	@$(OBJCACHE) $(TOP_CXX) -std=c++17 -O2 -Wall -MMD -MP -I$(TOP_OBJ) -isystem $(TOP_VROOT)/include \
	  -isystem $(TOP_VROOT)/include/vltstd -Idv/top -c -o $@ $< || { echo "FAIL top-build: $< does not compile"; exit 1; }

$(TOP_BIN): $(TOP_LIB) dv/top/test_flow.cc
	@$(TOP_CXX) -o $@.$$$$ $(TOP_TB_OBJS) $(TOP_LIB) $(TOP_OBJ)/libverilated.a -pthread -latomic \
	  && mv -f $@.$$$$ $@ || { echo "FAIL top-build: testbench does not link"; exit 1; }

$(TOP_SMOKE_RULES): dv/gen/ruleset.py dv/gen/mwrules.py
	@mkdir -p $(TOP_BUILD)
	@$(TOP_PYTHON) dv/gen/ruleset.py --seed 3 --contents 40 --rules 60 --headers 12 --positional 0 \
	  --out $@.$$$$ > /dev/null && mv -f $@.$$$$ $@

$(TOP_SMOKE_PCAP): $(TOP_SMOKE_RULES) dv/gen/traffic.py
	@$(TOP_PYTHON) dv/gen/traffic.py --seed 7 --flows 40 --rules $(TOP_SMOKE_RULES) --out $@.$$$$ > /dev/null \
	  && mv -f $@.$$$$ $@

$(TOP_MIX_PCAP): $(TOP_CORNER_RULES) dv/gen/traffic.py
	@$(TOP_PYTHON) dv/gen/traffic.py --seed 12 --flows 40 --udp 0.4 --reorder --rules $(TOP_CORNER_RULES) \
	  --out $@.$$$$ > /dev/null && mv -f $@.$$$$ $@

$(TOP_CORNER_RULES): dv/gen/ruleset.py dv/gen/mwrules.py
	@mkdir -p $(TOP_BUILD)
	@$(TOP_PYTHON) dv/gen/ruleset.py --seed 3 --contents 60 --rules 150 --headers 16 --positional 0 \
	  --out $@.$$$$ > /dev/null && mv -f $@.$$$$ $@

$(TOP_CORNER_PCAP): $(TOP_CORNER_RULES) dv/gen/traffic.py
	@$(TOP_PYTHON) dv/gen/traffic.py --profile corner --seed 1 --rules $(TOP_CORNER_RULES) --out $@.$$$$ \
	  > /dev/null && mv -f $@.$$$$ $@

$(TOP_FULL_RULES): dv/gen/ruleset.py dv/gen/mwrules.py
	@mkdir -p $(TOP_BUILD)
	@$(TOP_PYTHON) dv/gen/ruleset.py --seed 1 --positional 0 --out $@.$$$$ > /dev/null && mv -f $@.$$$$ $@

test-top-smoke: top-build $(TOP_SMOKE_PCAP)
	@$(TOP_RUN) --test smoke --seed 7 --rules $(TOP_SMOKE_RULES) --pcap $(TOP_SMOKE_PCAP) \
	  --mac-errors 0.02 --ready 0.5 || { echo "FAIL test-top-smoke"; exit 1; }

# reordered segments, more UDP, half the groups fail closed, parse errors dropped
test-top-mix: top-build $(TOP_MIX_PCAP)
	@$(TOP_RUN) --test mix --seed 12 --rules $(TOP_CORNER_RULES) --pcap $(TOP_MIX_PCAP) \
	  --mac-errors 0.02 --ready 0.6 --fail-closed 0xf0f0 --parse-drop || { echo "FAIL test-top-mix"; exit 1; }

# a ring of 16 records that software never consumes
test-top-ring: top-build $(TOP_SMOKE_PCAP)
	@$(TOP_RUN) --test ring --seed 8 --rules $(TOP_SMOKE_RULES) --pcap $(TOP_SMOKE_PCAP) --ring-full \
	  || { echo "FAIL test-top-ring"; exit 1; }

# half of the rule groups fail closed
test-top-corner: top-build $(TOP_CORNER_PCAP)
	@$(TOP_RUN) --test corner --seed 6 --rules $(TOP_CORNER_RULES) --pcap $(TOP_CORNER_PCAP) \
	  --fail-closed 0x00ff --ready 0.8 || { echo "FAIL test-top-corner"; exit 1; }

# seven flows in each of 16 four-way cache sets, so every packet misses and evicts
test-top-evict: top-build
	@$(TOP_RUN) --test evict --seed 9 || { echo "FAIL test-top-evict"; exit 1; }

# error responses on 2% of DRAM bursts, the flows' group failing closed; only the invariants
# are checked because the model cannot know which packets lose their context
test-top-dramerr: top-build
	@$(TOP_RUN) --test dramerr --seed 11 --dram-errors 0.02 --fail-closed 0x0001 \
	  || { echo "FAIL test-top-dramerr"; exit 1; }

# test-top-linerate and test-top-latency with no rule loaded, so no candidate reaches mw_ver or
# mw_rul
test-top-linerate-norules: top-build
	@$(TOP_RUN) --test linerate --seed 2 || { echo "FAIL test-top-linerate-norules"; exit 1; }

test-top-latency-norules: top-build
	@$(TOP_RUN) --test latency --seed 3 || { echo "FAIL test-top-latency-norules"; exit 1; }

test-top-reset: top-build
	@$(TOP_RUN) --test reset --seed 4 || { echo "FAIL test-top-reset"; exit 1; }

test-top-false: top-build $(TOP_FULL_RULES)
	@$(TOP_RUN) --test false --seed 5 --rules $(TOP_FULL_RULES) || { echo "FAIL test-top-false"; exit 1; }

# the table compiler alone, for writing an image file from a rule set
top-compile: $(TOP_BUILD)/mw_compile

$(TOP_BUILD)/mw_compile: dv/top/compile/mw_compile_main.cc dv/top/compile/mw_compile.cc $(TOP_HEADERS) \
  dv/model/model.cc dv/model/flow.cc dv/model/parse.cc dv/model/rules.cc dv/model/pcap.cc dv/model/content.cc
	@mkdir -p $(TOP_BUILD)
	@$(TOP_CXX) -std=c++17 -O2 -Wall -o $@ dv/top/compile/mw_compile_main.cc dv/top/compile/mw_compile.cc \
	  dv/model/model.cc dv/model/flow.cc dv/model/parse.cc dv/model/rules.cc dv/model/pcap.cc dv/model/content.cc

# Content tests with the mw_ver to mw_rul tap: pending chains, streams from the generator, the
# full string and rule set, and the shared-content cost
TOP_STREAM_RULES := $(TOP_BUILD)/stream_rules.txt
TOP_STREAM_PCAP := $(TOP_BUILD)/stream.pcap
TOP_FULLSET_RULES := $(TOP_BUILD)/fullset_rules.txt
TOP_FULL_PCAP := $(TOP_BUILD)/full.pcap
TOP_TESTS += test-top-chains test-top-stream test-top-fullset test-top-shared135 test-top-swap test-top-swapreset
.PHONY: test-top-chains test-top-stream test-top-fullset test-top-shared135 test-top-swap test-top-swapreset

$(TOP_STREAM_RULES): dv/gen/ruleset.py dv/gen/mwrules.py
	@mkdir -p $(TOP_BUILD)
	@$(TOP_PYTHON) dv/gen/ruleset.py --seed 21 --contents 400 --rules 800 --headers 16 --positional 0.3 \
	  --shared 40 --case-pair --out $@.$$$$ > /dev/null && mv -f $@.$$$$ $@

$(TOP_STREAM_PCAP): $(TOP_STREAM_RULES) dv/gen/traffic.py
	@$(TOP_PYTHON) dv/gen/traffic.py --seed 22 --flows 48 --udp 0.2 --plants 12 --rules $(TOP_STREAM_RULES) \
	  --out $@.$$$$ > /dev/null && mv -f $@.$$$$ $@

$(TOP_FULLSET_RULES): dv/gen/ruleset.py dv/gen/mwrules.py
	@mkdir -p $(TOP_BUILD)
	@$(TOP_PYTHON) dv/gen/ruleset.py --seed 23 --shared 135 --case-pair --out $@.$$$$ > /dev/null && mv -f $@.$$$$ $@

$(TOP_FULL_PCAP): $(TOP_FULLSET_RULES) dv/gen/traffic.py
	@$(TOP_PYTHON) dv/gen/traffic.py --seed 23 --flows 40 --udp 0.2 --plants 12 --rules $(TOP_FULLSET_RULES) \
	  --out $@.$$$$ > /dev/null && mv -f $@.$$$$ $@

test-top-chains: top-build
	@$(TOP_RUN) --test chains --seed 21 --ready 0.7 || { echo "FAIL test-top-chains"; exit 1; }

test-top-stream: top-build $(TOP_STREAM_PCAP)
	@$(TOP_RUN) --test stream --seed 22 --rules $(TOP_STREAM_RULES) --pcap $(TOP_STREAM_PCAP) --ready 0.8 \
	  || { echo "FAIL test-top-stream"; exit 1; }

# the tables go on the table write bus (dv/top/backdoor.cc), 624,000 cycles for the full set;
# outside make test because the run takes two to five minutes
test-top-fullset: top-build $(TOP_FULL_PCAP)
	@timeout 960 $(TOP_BIN) +verilator+rand+reset+2 --test fullset --seed 23 --rules $(TOP_FULLSET_RULES) \
	  --pcap $(TOP_FULL_PCAP) --seconds 900 --watchdog 8000000 || { echo "FAIL test-top-fullset"; exit 1; }

# Line rate and latency with the full set of test-top-fullset, loaded on the table write bus as
# there. Outside make test for the same reason, and with twice its wall-clock limit, because a
# run took up to 9 minutes beside other builds.
test-top-linerate: top-build $(TOP_FULLSET_RULES)
	@timeout 1860 $(TOP_BIN) +verilator+rand+reset+2 --test linerate --seed 2 --rules $(TOP_FULLSET_RULES) \
	  --table-bus --seconds 1800 --watchdog 8000000 || { echo "FAIL test-top-linerate"; exit 1; }

test-top-latency: top-build $(TOP_FULLSET_RULES)
	@timeout 1860 $(TOP_BIN) +verilator+rand+reset+2 --test latency --seed 3 --rules $(TOP_FULLSET_RULES) \
	  --table-bus --seconds 1800 --watchdog 8000000 || { echo "FAIL test-top-latency"; exit 1; }

test-top-shared135: top-build
	@$(TOP_RUN) --test shared135 --seed 24 || { echo "FAIL test-top-shared135"; exit 1; }

# epoch swaps under line-rate traffic, each frame checked under the version of its stamp
test-top-swap: top-build
	@$(TOP_RUN) --test swap --seed 25 || { echo "FAIL test-top-swap"; exit 1; }

test-top-swapreset: top-build
	@$(TOP_RUN) --test swapreset --seed 26 || { echo "FAIL test-top-swapreset"; exit 1; }

# Long flows, the split request of DR-7 and one flow at line rate (dv/top/test_longflow.cc),
# the tables loaded on the table write bus
TOP_TESTS += test-top-wrap test-top-wrapfix test-top-setcap test-top-dr7split test-top-oneflow
.PHONY: test-top-wrap test-top-wrapfix test-top-setcap test-top-dr7split test-top-oneflow

test-top-wrap: top-build
	@$(TOP_RUN) --test wrap --seed 51 || { echo "FAIL test-top-wrap"; exit 1; }

test-top-wrapfix: top-build
	@$(TOP_RUN) --test wrapfix --seed 58 || { echo "FAIL test-top-wrapfix"; exit 1; }

test-top-setcap: top-build
	@$(TOP_RUN) --test setcap --seed 52 || { echo "FAIL test-top-setcap"; exit 1; }

test-top-dr7split: top-build
	@$(TOP_RUN) --test dr7split --seed 53 || { echo "FAIL test-top-dr7split"; exit 1; }

test-top-oneflow: top-build
	@$(TOP_RUN) --test oneflow --seed 54 || { echo "FAIL test-top-oneflow"; exit 1; }

# held segments, drains, aging and design-review cases (dv/top/test_flow.cc), with a longer wall
# clock limit than the other tests because each runs 50,000 to 150,000 cycles
TOP_FLOW_RUN := timeout 330 $(TOP_BIN) +verilator+rand+reset+2 --seconds 300
TOP_TESTS += test-top-ooo test-top-held test-top-held-timeout test-top-held-park test-top-held-reset \
  test-top-held-overlap test-top-held-evict test-top-aging test-top-aging-held test-top-dr1 test-top-dr3 \
  test-top-dr8 test-top-dr10

.PHONY: test-top-ooo test-top-held test-top-held-timeout test-top-held-park test-top-held-reset test-top-aging test-top-missrate test-top-dr1 \
  test-top-dr3 test-top-dr5 test-top-dr8 test-top-dr10 test-top-held-overlap test-top-held-evict test-top-held-pool \
  test-top-aging-held

# reordered, duplicated and overlapping segments of 48 flows, MAC errors, egress backpressure;
# then the model's reassembly of the good frames against tshark's stream following
TOP_OOO_PCAP := $(TOP_BUILD)/ooo.pcap
test-top-ooo: top-build build/model/mw_model
	@rm -f $(TOP_OOO_PCAP); status=0; \
	$(TOP_FLOW_RUN) --test ooo --seed 21 --mac-errors 0.03 --ready 0.6 --pcap-out $(TOP_OOO_PCAP) || status=1; \
	command -v tshark > /dev/null || { echo "tshark is not installed"; status=1; }; \
	$(TOP_PYTHON) dv/model/check_reasm.py --hold --model build/model/mw_model $(TOP_OOO_PCAP) || status=1; \
	[ $$status = 0 ] || { echo "FAIL test-top-ooo"; exit 1; }

test-top-held: top-build
	@$(TOP_FLOW_RUN) --test held --seed 22 --ready 0.7 || { echo "FAIL test-top-held"; exit 1; }

test-top-held-timeout: top-build
	@$(TOP_FLOW_RUN) --test held-timeout --seed 31 || { echo "FAIL test-top-held-timeout"; exit 1; }

test-top-held-park: top-build
	@$(TOP_FLOW_RUN) --test held-park --seed 32 || { echo "FAIL test-top-held-park"; exit 1; }

test-top-held-reset: top-build
	@$(TOP_FLOW_RUN) --test held-reset --seed 23 || { echo "FAIL test-top-held-reset"; exit 1; }

test-top-aging: top-build
	@$(TOP_FLOW_RUN) --test aging --seed 24 || { echo "FAIL test-top-aging"; exit 1; }

# copies with other bytes over held segments, and the 64 KiB window, in both fail modes
test-top-held-overlap: top-build
	@$(TOP_FLOW_RUN) --test held-overlap --seed 33 --ready 0.7 || { echo "FAIL test-top-held-overlap"; exit 1; }

# flows evicted with held segments: parked frames while the set turns over, a fifth held
# segment and a new hold after the return
test-top-held-evict: top-build
	@$(TOP_FLOW_RUN) --test held-evict --seed 34 --ready 0.7 || { echo "FAIL test-top-held-evict"; exit 1; }

# 16,384 flows holding a segment, then one more hold in each fail mode and eight gaps closed;
# outside make test because of its run time (about 33,000 frames with misses, five minutes)
test-top-held-pool: top-build
	@timeout 3000 $(TOP_BIN) +verilator+rand+reset+2 --test held-pool --seed 35 --watchdog 30000000 --seconds 2900 \
	  || { echo "FAIL test-top-held-pool"; exit 1; }

# aging next to held segments and eviction
test-top-aging-held: top-build
	@$(TOP_FLOW_RUN) --test aging-held --seed 36 || { echo "FAIL test-top-aging-held"; exit 1; }

# 256-byte frames over 1M flows in a 2^19-bucket table, every frame a miss; outside make test
# because the directory sweep alone takes about 750,000 cycles
test-top-missrate: top-build
	@timeout 3000 $(TOP_BIN) +verilator+rand+reset+2 --test missrate --seed 25 --watchdog 30000000 --seconds 2900 \
	  || { echo "FAIL test-top-missrate"; exit 1; }

test-top-dr1: top-build
	@$(TOP_FLOW_RUN) --test dr1 --seed 26 || { echo "FAIL test-top-dr1"; exit 1; }

test-top-dr3: top-build
	@$(TOP_FLOW_RUN) --test dr3 --seed 27 || { echo "FAIL test-top-dr3"; exit 1; }

# 8,192 flows twice over, outside make test because of its run time
test-top-dr5: top-build
	@timeout 900 $(TOP_BIN) +verilator+rand+reset+2 --test dr5 --seed 28 --watchdog 4000000 --seconds 880 \
	  || { echo "FAIL test-top-dr5"; exit 1; }

test-top-dr8: top-build
	@$(TOP_FLOW_RUN) --test dr8 --seed 29 --ready 0.5 || { echo "FAIL test-top-dr8"; exit 1; }

test-top-dr10: top-build
	@$(TOP_FLOW_RUN) --test dr10 --seed 30 || { echo "FAIL test-top-dr10"; exit 1; }

# rounds of new flows aged out oldest first at load one half, with a crowded bucket group that
# overflows to the stash; the directory is checked against the live flows after every round
TOP_TESTS += test-top-churn
.PHONY: test-top-churn
test-top-churn: top-build
	@$(TOP_FLOW_RUN) --test churn --seed 37 || { echo "FAIL test-top-churn"; exit 1; }

# Mirror ring tests (dv/top/test_mirror.cc, included by top_test.cc)
TOP_TESTS += test-top-mirror test-top-mirror-full test-top-mirror-host test-top-mirror-irq test-top-mirror-reset \
  test-top-mirror-rate test-top-mirror-latency
.PHONY: test-top-mirror test-top-mirror-full test-top-mirror-host test-top-mirror-irq test-top-mirror-reset \
  test-top-mirror-rate test-top-mirror-latency

$(TOP_BIN): dv/top/test_mirror.cc

# pass, drop, block, alert and parse drop with mirror actions, buffers that cut the copy
test-top-mirror: top-build
	@$(TOP_RUN) --test mirror --seed 41 || { echo "FAIL test-top-mirror"; exit 1; }

# ring full, more than four copies outstanding, a descriptor read error
test-top-mirror-full: top-build
	@$(TOP_RUN) --test mirror-full --seed 42 || { echo "FAIL test-top-mirror-full"; exit 1; }

# host backpressure, slow and failing responses on the mirror writes, alerts on the same channel
test-top-mirror-host: top-build
	@$(TOP_RUN) --test mirror-host --seed 43 || { echo "FAIL test-top-mirror-host"; exit 1; }

test-top-mirror-irq: top-build
	@$(TOP_RUN) --test mirror-irq --seed 44 || { echo "FAIL test-top-mirror-irq"; exit 1; }

# reset in mid-copy and a register access in the first cycle after it
test-top-mirror-reset: top-build
	@$(TOP_RUN) --test mirror-reset --seed 45 || { echo "FAIL test-top-mirror-reset"; exit 1; }

# every frame mirrored at line rate, 64- and 1,518-byte frames on the wire
test-top-mirror-rate: top-build
	@$(TOP_RUN) --test mirror-rate --seed 46 || { echo "FAIL test-top-mirror-rate"; exit 1; }

# host reads and writes answered after 400 cycles, one flow in four and every frame mirrored
test-top-mirror-latency: top-build
	@$(TOP_RUN) --test mirror-latency --seed 47 || { echo "FAIL test-top-mirror-latency"; exit 1; }

# Tables loaded on mw_csr's table write bus instead of AXI4-Lite, for the full set. The RAM
# wrappers' simulation-only read port (MW_RAM_BACKDOOR) lets test-top-tableload compare every
# RAM word after the same image is loaded both ways.
TOP_FLAGS += +define+MW_RAM_BACKDOOR -Irtl/common
TOP_TAPS += dv/top/mw_table_bus.vlt
TOP_CXX_SOURCES += dv/top/backdoor.cc
$(TOP_LIB): dv/top/mw_table_bus.vlt
$(TOP_BIN): dv/top/backdoor.cc dv/common/bits.h
TOP_TESTS := $(filter-out test-top-fullset,$(TOP_TESTS)) test-top-tableload
.PHONY: test-top-tableload

# two models in turn, so the wall-clock limit is per model
test-top-tableload: top-build $(TOP_STREAM_RULES)
	@timeout 600 $(TOP_BIN) +verilator+rand+reset+2 --test tableload --seed 31 --rules $(TOP_STREAM_RULES) \
	  --seconds 280 || { echo "FAIL test-top-tableload"; exit 1; }

# swaps while segments are held and flows drain, each frame checked under the rule version of
# its stamp and a held frame under that of its re-injection (dv/top/test_swap_held.cc)
TOP_TESTS += test-top-swap-held
.PHONY: test-top-swap-held
$(TOP_BIN): dv/top/test_swap_held.cc

test-top-swap-held: top-build
	@$(TOP_RUN) --test swap-held --seed 27 || { echo "FAIL test-top-swap-held"; exit 1; }

# resets at a hold move, a re-injection read, a swap with frames held and a mirror copy, every
# input offering a transfer during the reset, then held segments and copies after bring-up
TOP_TESTS += test-top-reset-paths
.PHONY: test-top-reset-paths
$(TOP_BIN): dv/top/test_reset_paths.cc

test-top-reset-paths: top-build
	@$(TOP_FLOW_RUN) --test reset-paths --seed 38 || { echo "FAIL test-top-reset-paths"; exit 1; }

# flows that age after their hold timeout, in each fail mode, evicted with the segment or cached
TOP_TESTS += test-top-aging-timeout
.PHONY: test-top-aging-timeout
test-top-aging-timeout: top-build
	@$(TOP_FLOW_RUN) --test aging-timeout --seed 38 || { echo "FAIL test-top-aging-timeout"; exit 1; }

# a miss in the cache set of a flow between its hold-timeout FLUSH and mw_tro's DRAIN_MARK, in
# each fail mode, swept over 16 offsets
TOP_TESTS += test-top-flush-race
.PHONY: test-top-flush-race
test-top-flush-race: top-build
	@$(TOP_FLOW_RUN) --test flush-race --seed 39 || { echo "FAIL test-top-flush-race"; exit 1; }

# hold-timeout FLUSHes of stash flows, cached and in DRAM, in each fail mode
TOP_TESTS += test-top-flush-stash
.PHONY: test-top-flush-stash
test-top-flush-stash: top-build
	@$(TOP_FLOW_RUN) --test flush-stash --seed 40 || { echo "FAIL test-top-flush-stash"; exit 1; }

# Flow-table hazards (dv/top/test_flw_hazard.cc). The relocation run needs a stash that fills,
# so it has a build of its own with 64 slots and 4 stash entries, and its testbench objects are
# compiled against that build's headers.
$(TOP_BIN): dv/top/test_flw_hazard.cc

TOP_SMALL_BUILD := build/top_small
TOP_SMALL_OBJ := $(TOP_SMALL_BUILD)/obj
TOP_SMALL_LIB := $(TOP_SMALL_OBJ)/Vmw_top__ALL.a
TOP_SMALL_BIN := $(TOP_SMALL_BUILD)/test_top
TOP_SMALL_SLOTS := 64
TOP_SMALL_STASH := 4
TOP_SMALL_PARAMS := -GSLOTS=$(TOP_SMALL_SLOTS) -GSTASH_ENTRIES=$(TOP_SMALL_STASH)
TOP_SMALL_TB := $(TOP_SMALL_BUILD)/tb
TOP_SMALL_TB_OBJS := $(patsubst %.cc,$(TOP_SMALL_TB)/%.o,$(TOP_CXX_SOURCES))
TOP_SMALL_RUN := timeout 330 $(TOP_SMALL_BIN) +verilator+rand+reset+2 --seconds 300

.PHONY: top-small-build
top-small-build:
	@mkdir -p $(TOP_SMALL_BUILD)
	@flock $(TOP_SMALL_BUILD)/.lock $(MAKE) --no-print-directory -j $(TOP_JOBS) $(TOP_SMALL_BIN)

$(TOP_SMALL_LIB): $(TOP_RTL) dv/top/mw_table_bus.vlt
	@mkdir -p $(TOP_SMALL_BUILD)
	@$(VERILATOR) $(TOP_FLAGS) $(TOP_SMALL_PARAMS) -Mdir $(TOP_SMALL_OBJ) $(TOP_CONFIG) -f rtl/mw_top.f dv/sva/*.sv \
	  $(TOP_TAPS) > $(TOP_SMALL_BUILD)/build.log 2>&1 || { grep -E "%Error" -A4 $(TOP_SMALL_BUILD)/build.log | head -n 40; \
	  echo "FAIL top-small-build: see $(TOP_SMALL_BUILD)/build.log"; exit 1; }

$(TOP_SMALL_TB)/%.o: %.cc $(TOP_SMALL_LIB) $(TOP_HEADERS)
	@mkdir -p $(dir $@)
	@$(OBJCACHE) $(TOP_CXX) -std=c++17 -O2 -Wall -MMD -MP -DMW_TOP_SLOTS=$(TOP_SMALL_SLOTS) \
	  -DMW_TOP_STASH=$(TOP_SMALL_STASH) -I$(TOP_SMALL_OBJ) -isystem $(TOP_VROOT)/include \
	  -isystem $(TOP_VROOT)/include/vltstd -Idv/top -c -o $@ $< || { echo "FAIL top-small-build: $< does not compile"; exit 1; }

$(TOP_SMALL_BIN): $(TOP_SMALL_TB_OBJS) dv/top/test_flow.cc dv/top/test_mirror.cc dv/top/test_flw_hazard.cc \
  dv/top/test_held_cases.cc
	@$(TOP_CXX) -o $@.$$$$ $(TOP_SMALL_TB_OBJS) $(TOP_SMALL_LIB) $(TOP_SMALL_OBJ)/libverilated.a -pthread -latomic \
	  && mv -f $@.$$$$ $@ || { echo "FAIL top-small-build: testbench does not link"; exit 1; }
-include $(TOP_SMALL_TB_OBJS:.o=.d)

TOP_TESTS += test-top-relocate test-top-defer-bound test-top-gen-wrap
.PHONY: test-top-relocate test-top-defer-bound test-top-gen-wrap

# hot buckets that fill the stash, relocations after the hot flows leave the cache, then
# move-back at aging visits
test-top-relocate: top-small-build
	@$(TOP_SMALL_RUN) --test relocate --seed 51 \
	  || { echo "FAIL test-top-relocate"; exit 1; }

# a drain mark while new flows take every handler they may behind 4,000-cycle DRAM reads
test-top-defer-bound: top-build
	@$(TOP_FLOW_RUN) --test defer-bound --seed 52 || { echo "FAIL test-top-defer-bound"; exit 1; }

# 24 rounds of 64 misses, so every handler generation wraps, with hits of a cached flow in each
test-top-gen-wrap: top-build
	@$(TOP_FLOW_RUN) --test gen-wrap --seed 53 || { echo "FAIL test-top-gen-wrap"; exit 1; }

# the reordering run with 160 flows on the 64-slot build, so that packets of one cache set
# meet in the lookup all the time while drains start and end
TOP_TESTS += test-top-ooo-small
.PHONY: test-top-ooo-small
test-top-ooo-small: top-small-build
	@$(TOP_SMALL_RUN) --test ooo --seed 61 --frames 160 --mac-errors 0.03 --ready 0.6 \
	  || { echo "FAIL test-top-ooo-small"; exit 1; }

# a flow's third frame offered at 80 offsets around the replay of its parked frame
TOP_TESTS += test-top-replay-tail
.PHONY: test-top-replay-tail
test-top-replay-tail: top-build
	@$(TOP_FLOW_RUN) --test replay-tail --seed 54 || { echo "FAIL test-top-replay-tail"; exit 1; }

# five trials of four drains that end with long lists while misses fill the handlers, and a
# fifth drain that starts at a different delay in each
TOP_TESTS += test-top-defer-release
.PHONY: test-top-defer-release
test-top-defer-release: top-build
	@$(TOP_FLOW_RUN) --test defer-release --seed 56 || { echo "FAIL test-top-defer-release"; exit 1; }

# the same with the cached flow's way naming a drain handler
TOP_TESTS += test-top-gen-wrap-drain
.PHONY: test-top-gen-wrap-drain
test-top-gen-wrap-drain: top-build
	@$(TOP_FLOW_RUN) --test gen-wrap-drain --seed 57 || { echo "FAIL test-top-gen-wrap-drain"; exit 1; }

# owed drains with copies over the owed bytes, a fifth drain while four run, and two held
# copies at a fail-open hold timeout (dv/top/test_held_cases.cc)
TOP_TESTS += test-top-owed-overlap test-top-owed-drain test-top-timeout-two
.PHONY: test-top-owed-overlap test-top-owed-drain test-top-timeout-two test-top-drain-rate
$(TOP_BIN): dv/top/test_held_cases.cc

test-top-owed-overlap: top-build
	@$(TOP_FLOW_RUN) --test owed-overlap --seed 51 --ready 0.6 || { echo "FAIL test-top-owed-overlap"; exit 1; }

test-top-owed-drain: top-build
	@$(TOP_FLOW_RUN) --test owed-drain --seed 52 --ready 0.6 || { echo "FAIL test-top-owed-drain"; exit 1; }

test-top-timeout-two: top-build
	@$(TOP_FLOW_RUN) --test timeout-two --seed 53 --ready 0.8 || { echo "FAIL test-top-timeout-two"; exit 1; }

# four 9,000-byte frames held and drained under 64-byte frames at line rate; prints the move
# and re-injection rates, the drain time and the ingress stalls, and fails on a stall while the
# drain runs
TOP_TESTS += test-top-drain-rate
test-top-drain-rate: top-build
	@$(TOP_FLOW_RUN) --test drain-rate --seed 54 || { echo "FAIL test-top-drain-rate"; exit 1; }

# ingress stall while four held 9,000-byte frames drain under 64-byte frames at line rate
TOP_TESTS += test-top-drain-stall test-top-drain-stall-small
.PHONY: test-top-drain-stall test-top-drain-stall-small
test-top-drain-stall: top-build
	@$(TOP_FLOW_RUN) --test drain-stall --seed 59 || { echo "FAIL test-top-drain-stall"; exit 1; }

# the same on the 64-slot build
test-top-drain-stall-small: top-small-build
	@$(TOP_SMALL_RUN) --test drain-stall --seed 60 || { echo "FAIL test-top-drain-stall-small"; exit 1; }

# hold timeouts that fall due while another flow's FLUSH waits for slow DRAM reads
TOP_TESTS += test-top-timeout-flush
.PHONY: test-top-timeout-flush
test-top-timeout-flush: top-build
	@$(TOP_FLOW_RUN) --test timeout-flush --seed 55 || { echo "FAIL test-top-timeout-flush"; exit 1; }

# the cover points that no other test reaches, each checked against the model: strings of
# each kind, rules of 0 and 8 contents, a full candidate queue, held copies cut and
# overtaken, and a hand-over of buckets (dv/top/test_cover.cc)
TOP_TESTS += test-top-cover
.PHONY: test-top-cover
$(TOP_BIN): dv/top/test_cover.cc

test-top-cover: top-build
	@$(TOP_RUN) --test cover --seed 47 || { echo "FAIL test-top-cover"; exit 1; }

# Held-segment faults checked against the first copy of each stream, hold timeouts whose nearest
# entry lies at next or that meet the flow's own drain, the deferred-queue bound with a long
# parked list, and 64-byte line rate with aging at its fastest (dv/top/test_hazard_cases.cc)
TOP_TESTS += test-top-hs6 test-top-hs7 test-top-split-verdict test-top-split-wait test-top-hs8 test-top-hs9 test-top-hs13 \
  test-top-timeout-next test-top-flush-drain test-top-defer-long test-top-aging-rate
.PHONY: test-top-hs6 test-top-hs7 test-top-split-verdict test-top-split-wait test-top-hs8 test-top-hs9 test-top-hs13 \
  test-top-timeout-next test-top-flush-drain test-top-defer-long test-top-aging-rate
$(TOP_BIN): dv/top/test_hazard_cases.cc
$(TOP_SMALL_BIN): dv/top/test_hazard_cases.cc

test-top-hs6: top-build
	@$(TOP_FLOW_RUN) --test hs6 --seed 71 --ready 0.8 || { echo "FAIL test-top-hs6"; exit 1; }

test-top-hs7: top-build
	@$(TOP_FLOW_RUN) --test hs7 --seed 72 --ready 0.8 || { echo "FAIL test-top-hs7"; exit 1; }

test-top-split-verdict: top-build
	@$(TOP_FLOW_RUN) --test split-verdict --seed 76 --ready 0.8 || { echo "FAIL test-top-split-verdict"; exit 1; }

test-top-split-wait: top-build
	@$(TOP_FLOW_RUN) --test split-wait --seed 77 --ready 0.8 || { echo "FAIL test-top-split-wait"; exit 1; }

test-top-hs8: top-build
	@$(TOP_FLOW_RUN) --test hs8 --seed 73 --ready 0.8 || { echo "FAIL test-top-hs8"; exit 1; }

test-top-hs9: top-build
	@$(TOP_FLOW_RUN) --test hs9 --seed 74 --ready 0.8 || { echo "FAIL test-top-hs9"; exit 1; }

test-top-hs13: top-build
	@$(TOP_FLOW_RUN) --test hs13 --seed 75 || { echo "FAIL test-top-hs13"; exit 1; }

test-top-timeout-next: top-build
	@$(TOP_FLOW_RUN) --test timeout-next --seed 76 --ready 0.8 || { echo "FAIL test-top-timeout-next"; exit 1; }

test-top-flush-drain: top-build
	@$(TOP_FLOW_RUN) --test flush-drain --seed 77 --ready 0.5 || { echo "FAIL test-top-flush-drain"; exit 1; }

# three trials of about 60,000 cycles each, with twice the wall-clock limit of the other runs
test-top-defer-long: top-build
	@timeout 660 $(TOP_BIN) +verilator+rand+reset+2 --test defer-long --seed 78 --seconds 600 \
	  || { echo "FAIL test-top-defer-long"; exit 1; }

test-top-aging-rate: top-build
	@$(TOP_FLOW_RUN) --test aging-rate --seed 79 || { echo "FAIL test-top-aging-rate"; exit 1; }

# A segment failed closed behind mw_tro by a chain overflow or a set overflow, then its identical
# resend, header-only drop and block masks on one packet, and a packet without flow state after a
# directory read error (dv/top/test_verdict_cases.cc)
TOP_TESTS += test-top-fail-chain test-top-fail-set test-top-ho-mask test-top-dir-error
.PHONY: test-top-fail-chain test-top-fail-set test-top-ho-mask test-top-dir-error
$(TOP_BIN): dv/top/test_verdict_cases.cc

test-top-fail-chain: top-build
	@$(TOP_RUN) --test fail-chain --seed 81 --ready 0.8 || { echo "FAIL test-top-fail-chain"; exit 1; }

test-top-fail-set: top-build
	@$(TOP_RUN) --test fail-set --seed 82 --ready 0.8 || { echo "FAIL test-top-fail-set"; exit 1; }

test-top-ho-mask: top-build
	@$(TOP_RUN) --test ho-mask --seed 83 || { echo "FAIL test-top-ho-mask"; exit 1; }

# Four power-up states, the first from seed 84 on whose mw_tro slice at slot 0 has a live held
# entry under the scan, because a packet without a slot reads that slice
test-top-dir-error: top-build
	@$(TOP_RUN) --test dir-error --seed 84 || { echo "FAIL test-top-dir-error"; exit 1; }

# Held frames lost to DRAM error responses: SLVERR on every re-injection read of five flows'
# held frames, then their resends and normal drains; an error B response on a hold move; a
# split resend whose copy's read fails, then a swap (dv/top/test_heldread_cases.cc)
TOP_TESTS += test-top-held-read-err test-top-held-write-err test-top-split-copy-lost
.PHONY: test-top-held-read-err test-top-held-write-err test-top-split-copy-lost
$(TOP_BIN): dv/top/test_heldread_cases.cc

test-top-held-read-err: top-build
	@$(TOP_FLOW_RUN) --test held-read-err --seed 101 || { echo "FAIL test-top-held-read-err"; exit 1; }

test-top-held-write-err: top-build
	@$(TOP_FLOW_RUN) --test held-write-err --seed 102 --ready 0.8 || { echo "FAIL test-top-held-write-err"; exit 1; }

test-top-split-copy-lost: top-build
	@$(TOP_FLOW_RUN) --test split-copy-lost --seed 103 --ready 0.8 || { echo "FAIL test-top-split-copy-lost"; exit 1; }

# held frames read back with errors only behind their header beats, and a lost split copy before a swap
TOP_TESTS += test-top-held-read-late
.PHONY: test-top-held-read-late
test-top-held-read-late: top-build
	@$(TOP_FLOW_RUN) --test held-read-late --seed 104 --ready 0.8 || { echo "FAIL test-top-held-read-late"; exit 1; }

# Copies of held bytes beyond next (group 2 open, then closed) and while the drain waits, the
# tail hold of a resend that ends in held bytes, and the mirror and drop verdicts of pass 1 of
# a split resend carried to its copy (dv/top/test_heldcopy_cases.cc)
TOP_TESTS += test-top-heldcopy-beyond test-top-heldcopy-owed test-top-tail-hold test-top-split-carry
.PHONY: test-top-heldcopy-beyond test-top-heldcopy-owed test-top-tail-hold test-top-split-carry
$(TOP_BIN): dv/top/test_heldcopy_cases.cc
$(TOP_SMALL_BIN): dv/top/test_heldcopy_cases.cc

test-top-heldcopy-beyond: top-build
	@$(TOP_FLOW_RUN) --test heldcopy-beyond --seed 91 || { echo "FAIL test-top-heldcopy-beyond"; exit 1; }

test-top-heldcopy-owed: top-build
	@$(TOP_FLOW_RUN) --test heldcopy-owed --seed 92 || { echo "FAIL test-top-heldcopy-owed"; exit 1; }

test-top-tail-hold: top-build
	@$(TOP_FLOW_RUN) --test tail-hold --seed 93 --ready 0.8 || { echo "FAIL test-top-tail-hold"; exit 1; }

test-top-split-carry: top-build
	@$(TOP_FLOW_RUN) --test split-carry --seed 94 --ready 0.8 || { echo "FAIL test-top-split-carry"; exit 1; }

# split resends and a tail hold whose drain comes back after a rule swap, in both directions,
# one with a string across the held segment and the copy (dv/top/test_splitswap_cases.cc)
TOP_TESTS += test-top-split-swap
.PHONY: test-top-split-swap
$(TOP_BIN): dv/top/test_splitswap_cases.cc
$(TOP_SMALL_BIN): dv/top/test_splitswap_cases.cc

test-top-split-swap: top-build
	@$(TOP_FLOW_RUN) --test split-swap --seed 95 --ready 0.8 || { echo "FAIL test-top-split-swap"; exit 1; }
