# Flow-cache protocol models: `make` checks every configuration, `make counterexamples`
# checks that each rule of doc/flow_protocol.rst is needed.

BUILD ?= ../../build/murphi
RUMUR ?= rumur
CC ?= cc
LIMIT ?= 300

MSG := flw_msg.m
STREAM := flw_stream.m

# configurations: the model file and the constants changed from it
SRC_msg_drain := $(MSG)
SET_msg_drain := ENABLE_RESET=false AGING_VISITS=0 NBAD=0 PERM_LO=2 PERM_HI=3 NSEG1=1 PQ=1
SRC_msg_bad := $(MSG)
SET_msg_bad := ENABLE_RESET=false AGING_VISITS=0 NBAD=1 PERM_LO=2 PERM_HI=2 NSEG1=0 NSEG2=1 PQ=1
SRC_msg_aging := $(MSG)
SET_msg_aging := ENABLE_RESET=false AGING_VISITS=1 NBAD=0 PERM_LO=0 PERM_HI=0 MAXSEG=2 NSEG0=2 NSEG1=1 PQ=1
SRC_msg_reset := $(MSG)
SET_msg_reset := ENABLE_RESET=true AGING_VISITS=0 NBAD=0 PERM_LO=0 PERM_HI=0 MAXSEG=2 NSEG0=2 NSEG1=1 PQ=1
SRC_msg_collide := $(MSG)
SET_msg_collide := ENABLE_RESET=false AGING_VISITS=0 NBAD=0 PERM_LO=0 PERM_HI=0 MAXSEG=2 NSEG0=1 NSEG1=2 PQ=1
SRC_stream := $(STREAM)
SET_stream := PK1=1 NU=1
# MAC admission by park credit and the wait list
SRC_msg_wait_drain := $(MSG)
SET_msg_wait_drain := $(SET_msg_drain) ADMIT=2 PERM_LO=3
SRC_msg_wait_park := $(MSG)
SET_msg_wait_park := $(SET_msg_drain) ADMIT=2 NP=1 PERM_HI=2
SRC_msg_wait_slot := $(MSG)
SET_msg_wait_slot := $(SET_msg_drain) ADMIT=2 NS=1 NH=1 NSEG2=2 PERM_HI=2
SRC_msg_wait_aging := $(MSG)
SET_msg_wait_aging := $(SET_msg_aging) ADMIT=2 NH=1

MODELS := msg_drain msg_bad msg_aging msg_reset msg_collide stream \
          msg_wait_drain msg_wait_park msg_wait_slot msg_wait_aging

# counterexamples: a configuration with one rule switched off and the error it must give
SRC_cex_credit := $(MSG)
SET_cex_credit := $(SET_msg_drain) MAC_CREDITS=false NP=1 PERM_HI=2
ERR_cex_credit := deadlock|liveness
SRC_cex_goodend := $(MSG)
SET_cex_goodend := $(SET_msg_bad) DRAIN_AT_GOOD_END=false
ERR_cex_goodend := deadlock|liveness
SRC_cex_inflight := $(MSG)
SET_cex_inflight := $(SET_msg_drain) INFLIGHT_GUARD=false PERM_HI=2 SQ=3 DQ=3
ERR_cex_inflight := draining flow is not cached|another flow's context
SRC_cex_wbwait := $(MSG)
SET_cex_wbwait := $(SET_msg_collide) WB_WAIT=false NSEG0=2 NSEG1=1
ERR_cex_wbwait := stale context read|undefined value in ctx
SRC_cex_holdb := $(MSG)
SET_cex_holdb := $(SET_msg_collide) HOLD_TO_B=false NSEG0=2 NSEG1=1
ERR_cex_holdb := directory misses a flow|two flows share a flow index
SRC_cex_handover := $(MSG)
SET_cex_handover := $(SET_msg_collide) FLOW_HANDLERS=false
ERR_cex_handover := one handler per flow|out of arrival order
SRC_cex_aging := $(MSG)
SET_cex_aging := $(SET_msg_aging) AGING_OWNS=false
ERR_cex_aging := table does not
SRC_cex_sweep := $(MSG)
SET_cex_sweep := $(SET_msg_reset) RESET_SWEEP=false
ERR_cex_sweep := table does not
SRC_cex_boundary := $(STREAM)
SET_cex_boundary := $(SET_stream) TOKENS_AT_BOUNDARY=false
ERR_cex_boundary := stale slice
SRC_cex_tagfwd := $(STREAM)
SET_cex_tagfwd := $(SET_stream) TAG_FORWARD=false
ERR_cex_tagfwd := empty slice
SRC_cex_fwdnow := $(STREAM)
SET_cex_fwdnow := $(SET_stream) FWD_NOW=false
ERR_cex_fwdnow := stale slice
SRC_cex_fwdlast := $(STREAM)
SET_cex_fwdlast := $(SET_stream) FWD_LAST=false
ERR_cex_fwdlast := stale slice

SRC_cex_tablewait := $(STREAM)
SET_cex_tablewait := $(SET_stream) TABLE_WAIT=false
ERR_cex_tablewait := handler freed with parked frames

SRC_cex_admit := $(MSG)
SET_cex_admit := $(SET_msg_drain) ADMIT=1 NS=1 NH=1 PERM_HI=2
ERR_cex_admit := deadlock|liveness

COUNTEREXAMPLES := cex_admit cex_credit cex_goodend cex_inflight cex_wbwait cex_holdb cex_handover \
                   cex_aging cex_sweep cex_boundary cex_tagfwd cex_fwdnow cex_fwdlast cex_tablewait

.PHONY: all model counterexamples FORCE
.PRECIOUS: $(BUILD)/%
all model: $(MODELS:%=run-%)
counterexamples: $(COUNTEREXAMPLES:%=cex-%)

# a later NAME=VALUE replaces an earlier one
sets = $(foreach kv,$(1),-e 's/^  $(firstword $(subst =, ,$(kv))): [^;]*;/  $(firstword $(subst =, ,$(kv))): $(lastword $(subst =, ,$(kv)));/')

$(BUILD)/%: FORCE
	@mkdir -p $(BUILD)
	@sed $(call sets,$(SET_$*)) $(SRC_$*) > $@.m
	@$(RUMUR) --quiet --deadlock-detection stuck --output $@.c $@.m
	@$(CC) -O2 -mcx16 -o $@ $@.c -lpthread

run-%: $(BUILD)/%
	@start=$$(date +%s); \
	timeout $(LIMIT) $(BUILD)/$* > $(BUILD)/$*.log 2>&1; rc=$$?; \
	secs=$$(( $$(date +%s) - start )); \
	states=$$(grep -o '[0-9]* states,' $(BUILD)/$*.log | tail -1); \
	if [ $$rc -eq 124 ]; then echo "FAIL $* ran past $(LIMIT) s"; exit 1; fi; \
	if [ $$rc -ne 0 ] || ! grep -q 'No error found' $(BUILD)/$*.log; then \
	  echo "FAIL $* (see $(BUILD)/$*.log)"; exit 1; fi; \
	echo "PASS $* $$states $$secs s"

cex-%: $(BUILD)/%
	@start=$$(date +%s); \
	timeout $(LIMIT) $(BUILD)/$* > $(BUILD)/$*.log 2>&1; rc=$$?; \
	secs=$$(( $$(date +%s) - start )); \
	if [ $$rc -eq 124 ]; then echo "FAIL $* ran past $(LIMIT) s"; exit 1; fi; \
	if [ $$rc -ne 0 ] && grep -Eq "$(ERR_$*)" $(BUILD)/$*.log; then \
	  echo "PASS $* found: $(ERR_$*) ($$secs s)"; \
	else echo "FAIL $* did not find: $(ERR_$*)"; exit 1; fi

FORCE:
