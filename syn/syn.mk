# Synthesis and timing of the full-size design, unit by unit, ASAP7 slow corner, 2.5 ns
FLOW_HOME ?= /opt/orfs/flow
SYN_BUILD := build/syn
SYN_JOBS ?= 3

# Units in the order of the pipeline, with the parameters mw_top gives them
SYN_UNITS := mw_prs mw_hcl mw_flw mw_mem mw_tro mw_pbf mw_anc mw_ver mw_rul mw_vdt mw_hif mw_csr
SYN_PARAMS_mw_prs := PARK_SLACK 40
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
