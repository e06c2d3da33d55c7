# Synthesis and timing of the full-size design, unit by unit, ASAP7 slow corner, 2.5 ns
FLOW_HOME ?= /opt/orfs/flow
SYN_BUILD := build/syn
SYN_JOBS ?= 3

# Units in the order of the pipeline, with the parameters mw_top gives them
SYN_UNITS := mw_prs mw_hcl mw_flw mw_mem mw_tro mw_pbf mw_anc mw_ver mw_rul mw_vdt mw_hif mw_csr
SYN_PARAMS_mw_prs := PARK_ENTRIES 256
SYN_PARAMS_mw_hcl := GROUPS 16
SYN_PARAMS_mw_flw := SLOTS 8192 HANDLERS 64 PARK_ENTRIES 256
SYN_PARAMS_mw_tro := SLOTS 8192
SYN_PARAMS_mw_pbf := CELLS 4096
SYN_PARAMS_mw_anc := SLOTS 8192 REPLICAS 32
SYN_PARAMS_mw_ver := SLOTS 8192
SYN_PARAMS_mw_rul := SLOTS 8192 HANDLERS 64
SYN_PARAMS_mw_vdt := SLOTS 8192

# Units synthesized hierarchically: ABC maps each distinct module once, not the flattened unit.
# The slang front end copies a module for every instance unless instance caching is on, so
# without it the 16 groups of mw_hcl or the 288 probes of mw_anc were each mapped on their own.
SYN_HIER := SYNTH_HIERARCHICAL=1 SYNTH_SLANG_ARGS=--disable-instance-caching=false
SYN_HIER_UNITS := mw_hcl mw_flw mw_mem mw_anc mw_vdt
$(foreach u,$(SYN_HIER_UNITS),$(eval SYN_VARS_$(u) := $(SYN_HIER)))

# Units mapped with ABC's area script, whose one pass ends where the speed script's five
# passes over a million gates do not
SYN_VARS_mw_rul := $(SYN_HIER) ABC_AREA=1
SYN_VARS_mw_ver := $(SYN_HIER) ABC_AREA=1

# Units timed from their kept modules, because OpenROAD's buffering of the whole unit
# grew past 14 GB (mw_hcl, 3.4 million cells) or took 32 minutes (mw_ver, 1.2 million)
SYN_BLOCKS_mw_hcl := mw_hcl_group
SYN_BLOCKS_mw_ver := mw_ver_lane

# The flow makes 1_2_yosys.v and .sdc in one rule without grouping, so under -j it
# would run synthesis twice at once; -j1 keeps it to one run.
SYN_FLOW = $(MAKE) --no-print-directory -j1 -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  WORK_HOME=$(CURDIR)/$(SYN_BUILD)/$(1) MW_ROOT=$(CURDIR) MW_UNIT=$(1) \
  MW_PARAMS="$(SYN_PARAMS_$(1))" NUM_CORES=$(SYN_JOBS) $(SYN_VARS_$(1))

.PHONY: synth $(addprefix synth-,$(SYN_UNITS)) $(addprefix synth-timing-,$(SYN_UNITS))

# Every unit, even after one fails, then the table; a unit without figures fails it
synth:
	@echo "synth: the full-size design unit by unit from syn/config.mk, not mw_top in one run"
	@$(MAKE) --no-print-directory -k $(addprefix synth-,$(SYN_UNITS)) || true
	@scripts/syn_report.py $(SYN_BUILD) $(SYN_UNITS)

$(addprefix synth-,$(SYN_UNITS)): synth-%:
	@mkdir -p $(SYN_BUILD)/$*/report
	@echo "synth $*: log in $(SYN_BUILD)/$*/synth.log"
	@$(call SYN_FLOW,$*) synth > $(SYN_BUILD)/$*/synth.log 2>&1 || \
	  { tail -n 30 $(SYN_BUILD)/$*/synth.log; echo "FAIL synth $* (synthesis)"; exit 1; }
	@$(MAKE) --no-print-directory synth-timing-$*

# The timing step alone, on the unit's last netlist. A unit with SYN_BLOCKS is timed in two
# levels: each listed kept module alone with its buffering, then the unit in OpenSTA with
# those modules as their timing models.
$(addprefix synth-timing-,$(SYN_UNITS)): synth-timing-%:
	@mkdir -p $(SYN_BUILD)/$*/report
	@rm -f $(SYN_BUILD)/$*/report/figures.txt
	@$(if $(SYN_BLOCKS_$*),nice -n 10 syn/block_timing.py $(FLOW_HOME) $* $(SYN_BLOCKS_$*),\
	  $(call SYN_FLOW,$*) run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl \
	  MW_REPORT_DIR=$(CURDIR)/$(SYN_BUILD)/$*/report > $(SYN_BUILD)/$*/timing.log 2>&1 || \
	  { tail -n 30 $(SYN_BUILD)/$*/timing.log; echo "FAIL synth $* (timing)"; exit 1; }; \
	  cat $(SYN_BUILD)/$*/report/figures.txt)

# Layout, unit by unit. A unit past 40,000 cells at its full size is laid out at the reduced
# sizes below, and the cell counts are those of the layout flow's synthesis.
PNR_BUILD := build/pnr
PNR_JOBS ?= 8
PNR_PARALLEL ?= 3
# Threads of each unit while PNR_PARALLEL units are placed at once
PNR_PLACE_JOBS = $(shell expr \( $(PNR_JOBS) + $(PNR_PARALLEL) - 1 \) / $(PNR_PARALLEL))
# Each of a unit's two steps is stopped after this many hours and fails
PNR_HOURS ?= 4
PNR_UNITS := mw_mem mw_hif mw_csr mw_vdt mw_pbf mw_prs mw_tro mw_flw mw_anc mw_rul mw_hcl mw_ver

# mw_mem: 86,626 cells at full size, 25,001 here
PNR_PARAMS_mw_mem := WRITES_MAX 8 FLW_RBUF_BEATS 64 TRO_RBUF_BEATS 72
# mw_vdt: 65,261 at full size, 60,141 here (the three-cell egress buffer is fixed)
PNR_PARAMS_mw_vdt := SLOTS 1024
# mw_pbf: 119,649 at full size, 63,263 here
PNR_PARAMS_mw_pbf := CELLS 512
# mw_prs: 105,840 at full size, 106,395 here (the parser's datapath is fixed)
PNR_PARAMS_mw_prs := FIFO_BYTES 4096
# mw_tro: 190,324 at full size, 141,450 here
PNR_PARAMS_mw_tro := SLOTS 1024 HELD_FLOWS 1024
# mw_flw: 202,063 here
PNR_PARAMS_mw_flw := SLOTS 1024 HANDLERS 16 PARK_ENTRIES 64 PENDING_EVICTS 16 STASH_ENTRIES 32
# mw_anc: 251,955 here in a hierarchical count (the 96 window hashes are fixed)
PNR_PARAMS_mw_anc := SLOTS 1024 REPLICAS 2
# mw_rul: its modifier stage alone is 416,029 gates before mapping, at every size
PNR_PARAMS_mw_rul := SLOTS 32 HANDLERS 16 CONTENTS 256 RULES 1024 LISTS 512 MOD_BLOCKS 256 \
  BUCKETS 256 GROUPS 256
# mw_hcl: 3.37 million at full size, 468,968 here in a hierarchical count (a group is fixed)
PNR_PARAMS_mw_hcl := GROUPS 2
# mw_ver: 348,371 here in a hierarchical count (the candidate queue and root index are fixed)
PNR_PARAMS_mw_ver := SLOTS 1024 NODES 1024 QUALS 1024

# Each port needs room on the core's edge. mw_mem has 4,719 port bits on 3,400 um2 of cells
# and mw_vdt 5,469 on 11,300 um2, so their cores are sized for the ports, not the cells.
PNR_VARS_mw_mem := CORE_UTILIZATION=12
PNR_VARS_mw_vdt := CORE_UTILIZATION=7
PNR_VARS_mw_csr := CORE_UTILIZATION=25
PNR_VARS_mw_prs := CORE_UTILIZATION=25

PNR_FLOW = timeout $(PNR_HOURS)h nice -n 10 $(MAKE) --no-print-directory -j1 -C $(FLOW_HOME) \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(CURDIR)/$(PNR_BUILD)/$(1) \
  MW_ROOT=$(CURDIR) MW_UNIT=$(1) MW_PARAMS="$(PNR_PARAMS_$(1))" MW_LAYOUT=1 \
  NUM_CORES=$(2) $(PNR_VARS_$(1))

.PHONY: pnr $(addprefix pnr-,$(PNR_UNITS)) $(addprefix pnr-place-,$(PNR_UNITS))
.PHONY: $(addprefix pnr-check-,$(PNR_UNITS)) $(addprefix pnr-grt-,$(PNR_UNITS))

# Every unit to global routing, PNR_PARALLEL at a time with a share of the threads, then
# detailed routing one unit at a time with all of them. The detailed router of this OpenROAD
# grew past 12 GB on a unit of 42,000 cells, so two at once do not fit in 24 GB.
pnr:
	@echo "pnr: layout unit by unit from syn/config.mk, at the sizes in syn/syn.mk"
	@$(MAKE) --no-print-directory -k -j$(PNR_PARALLEL) $(addprefix pnr-place-,$(PNR_UNITS)) || true
	@$(MAKE) --no-print-directory -k $(addprefix pnr-,$(PNR_UNITS)) || true
	@scripts/pnr_report.py $(PNR_BUILD) $(PNR_UNITS)

# Synthesis, floorplan, placement, clock tree and global routing
$(addprefix pnr-place-,$(PNR_UNITS)): pnr-place-%:
	@mkdir -p $(PNR_BUILD)/$*
	@echo "pnr $*: to global routing, log in $(PNR_BUILD)/$*/place.log"
	@$(call PNR_FLOW,$*,$(PNR_PLACE_JOBS)) grt \
	  > $(PNR_BUILD)/$*/place.log 2>&1 || \
	  { tail -n 30 $(PNR_BUILD)/$*/place.log; echo "FAIL pnr $* (to global routing, or stopped after $(PNR_HOURS) hours)"; exit 1; }

# The whole flow, from where the build folder left it
$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	@mkdir -p $(PNR_BUILD)/$*
	@echo "pnr $*: log in $(PNR_BUILD)/$*/flow.log"
	@$(call PNR_FLOW,$*,$(PNR_JOBS)) finish > $(PNR_BUILD)/$*/flow.log 2>&1 || \
	  { tail -n 30 $(PNR_BUILD)/$*/flow.log; echo "FAIL pnr $* (flow, or stopped after $(PNR_HOURS) hours)"; exit 1; }
	@$(MAKE) --no-print-directory pnr-check-$*

# Corner slack and routing state of the finished layout, then the figures
$(addprefix pnr-check-,$(PNR_UNITS)): pnr-check-%:
	@rm -f $(PNR_BUILD)/$*/reports/asap7/milkweed_$*/base/6_layout.rpt
	@$(call PNR_FLOW,$*,$(PNR_JOBS)) run RUN_SCRIPT=$(CURDIR)/syn/layout_report.tcl RUN_LOG_NAME_STEM=layout_report > $(PNR_BUILD)/$*/report.log 2>&1 || \
	  { tail -n 30 $(PNR_BUILD)/$*/report.log; echo "FAIL pnr $* (report)"; exit 1; }
	@scripts/pnr_report.py $(PNR_BUILD) $*

# Slack after global routing, for a unit whose detailed routing has not finished. Its
# figures are estimates from the global routes, not the sign-off of pnr-check.
$(addprefix pnr-grt-,$(PNR_UNITS)): pnr-grt-%:
	@test -f $(PNR_BUILD)/$*/results/asap7/milkweed_$*/base/5_1_grt.odb || \
	  { echo "FAIL pnr-grt $*: no global route, run make pnr-place-$* first"; exit 1; }
	@$(call PNR_FLOW,$*,$(PNR_JOBS)) run RUN_SCRIPT=$(CURDIR)/syn/grt_report.tcl RUN_LOG_NAME_STEM=grt_report > $(PNR_BUILD)/$*/grt_report.log 2>&1 || \
	  { tail -n 30 $(PNR_BUILD)/$*/grt_report.log; echo "FAIL pnr-grt $* (report)"; exit 1; }
	@grep "^RESULT grt_" $(PNR_BUILD)/$*/grt_report.log | tee $(PNR_BUILD)/$*/grt_figures.txt
	@test $$(grep -c "^RESULT grt_" $(PNR_BUILD)/$*/grt_figures.txt) -eq 6 || \
	  { echo "FAIL pnr-grt $*: figures missing"; exit 1; }

# Gate-level checks on the synthesized netlist of the mw_csr layout build: one top-level test
# with the netlist in place of the unit's RTL, and the netlist alone through reset from
# unknown state in Icarus. A missing netlist is made by the flow's synthesis step alone.
GL_UNIT := mw_csr
GL_BUILD := build/gl
GL_NETLIST = $(PNR_BUILD)/$(GL_UNIT)/results/asap7/milkweed_$(GL_UNIT)/base/1_2_yosys.v
GL_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GL_CELLS = $(wildcard $(GL_CELL_DIR)/*RVT*.v) $(GL_CELL_DIR)/empty.v

# Verilator takes the platform's flops without their table models, as the flow's own dff.v
# does, and syn/gl_cells.v adds the asynchronous reset flop that dff.v lacks
GL_VERILATOR_CELLS = $(filter-out %_SEQ_RVT_TT_220101.v,$(GL_CELLS)) $(GL_CELL_DIR)/dff.v syn/gl_cells.v
GL_SVA = $(filter-out dv/sva/$(GL_UNIT)_chk.sv,$(wildcard dv/sva/*.sv))
GL_OBJ := $(GL_BUILD)/obj
GL_LIB := $(GL_OBJ)/Vmw_top__ALL.a
GL_TB := $(GL_BUILD)/tb
GL_TB_OBJS = $(patsubst %.cc,$(GL_TB)/%.o,$(TOP_CXX_SOURCES))
GL_BIN := $(GL_BUILD)/test_top_gl

.PHONY: gl-top gl-reset

$(GL_NETLIST):
	@mkdir -p $(PNR_BUILD)/$(GL_UNIT)
	@$(call PNR_FLOW,$(GL_UNIT),$(PNR_JOBS)) synth > $(PNR_BUILD)/$(GL_UNIT)/synth.log 2>&1 || \
	  { tail -n 30 $(PNR_BUILD)/$(GL_UNIT)/synth.log; echo "FAIL $(GL_UNIT) synthesis"; exit 1; }

$(GL_LIB): $(GL_NETLIST) $(TOP_RTL) syn/gl_cells.v
	@mkdir -p $(GL_BUILD)
	@grep -v "rtl/$(GL_UNIT:mw_%=%)/" rtl/mw_top.f > $(GL_BUILD)/rtl.f
	@$(VERILATOR) $(TOP_FLAGS) -Wno-SPECIFYIGN -Wno-TIMESCALEMOD -Mdir $(GL_OBJ) $(TOP_CONFIG) -f $(GL_BUILD)/rtl.f \
	  $(GL_NETLIST) $(GL_VERILATOR_CELLS) $(GL_SVA) $(TOP_TAPS) > $(GL_BUILD)/build.log 2>&1 || \
	  { grep -E "%Error" -A4 $(GL_BUILD)/build.log | head -n 40; echo "FAIL gl-top: see $(GL_BUILD)/build.log"; exit 1; }

$(GL_TB)/%.o: %.cc $(GL_LIB) $(TOP_HEADERS)
	@mkdir -p $(dir $@)
	@$(OBJCACHE) $(TOP_CXX) -std=c++17 -O2 -Wall -MMD -MP -I$(GL_OBJ) -isystem $(TOP_VROOT)/include \
	  -isystem $(TOP_VROOT)/include/vltstd -Idv/top -c -o $@ $< || { echo "FAIL gl-top: $< does not compile"; exit 1; }

$(GL_BIN): $(GL_LIB) $(GL_TB_OBJS)
	@$(TOP_CXX) -o $@ $(GL_TB_OBJS) $(GL_LIB) $(GL_OBJ)/libverilated.a -pthread -latomic || \
	  { echo "FAIL gl-top: testbench does not link"; exit 1; }

# The smoke test of make test, on the same frames, rules and seed
gl-top: $(GL_BIN) $(TOP_SMOKE_PCAP)
	@timeout 900 $(GL_BIN) +verilator+rand+reset+2 --test smoke --seed 7 --rules $(TOP_SMOKE_RULES) \
	  --pcap $(TOP_SMOKE_PCAP) --mac-errors 0.02 --ready 0.5 --seconds 880 || { echo "FAIL gl-top"; exit 1; }
	@echo "PASS gl-top: test-top-smoke with the synthesized $(GL_UNIT) netlist"

gl-reset: $(GL_NETLIST)
	@mkdir -p $(GL_BUILD)
	@scripts/gl_reset_tb.py $(GL_NETLIST) $(GL_UNIT) $(GL_BUILD)/reset_tb.v
	@iverilog -g2005 -o $(GL_BUILD)/reset.vvp $(GL_BUILD)/reset_tb.v $(GL_NETLIST) $(GL_CELLS) \
	  > $(GL_BUILD)/reset_build.log 2>&1 || { tail -n 20 $(GL_BUILD)/reset_build.log; echo "FAIL gl-reset (build)"; exit 1; }
	@vvp -n $(GL_BUILD)/reset.vvp > $(GL_BUILD)/reset.log 2>&1; grep -v "^VCD\|finish called" $(GL_BUILD)/reset.log | tail -n 40; \
	  grep -q "^PASS gl-reset" $(GL_BUILD)/reset.log
