/* Milkweed-DPI registers and table identifiers for software */

#ifndef MW_REGS_H
#define MW_REGS_H

/* Identification and control */
#define MW_REG_ID 0x0000u
#define MW_REG_STATUS 0x0004u
#define MW_REG_CONTROL 0x0008u
#define MW_REG_EPOCH 0x000Cu
#define MW_REG_PARSE_ACTION 0x0010u
#define MW_REG_FAIL_MODE 0x0014u
#define MW_REG_HOLD_TIMEOUT 0x0018u
#define MW_REG_IDLE_TIMEOUT 0x001Cu
#define MW_REG_CLOSE_TIMEOUT 0x0020u
#define MW_REG_AGING_RATE 0x0024u
#define MW_REG_TICK_DIV 0x0028u

/* DRAM regions */
#define MW_REG_DIR_BASE_LO 0x0040u
#define MW_REG_DIR_BASE_HI 0x0044u
#define MW_REG_CTX_BASE_LO 0x0048u
#define MW_REG_CTX_BASE_HI 0x004Cu
#define MW_REG_SET_BASE_LO 0x0050u
#define MW_REG_SET_BASE_HI 0x0054u
#define MW_REG_HELD_BASE_LO 0x0058u
#define MW_REG_HELD_BASE_HI 0x005Cu
#define MW_REG_STASH_BASE_LO 0x0060u
#define MW_REG_STASH_BASE_HI 0x0064u
#define MW_REG_BUCKETS_LOG2 0x0068u
#define MW_REG_FLOW_START 0x006Cu

/* Host alert ring */
#define MW_REG_ALERT_BASE_LO 0x0080u
#define MW_REG_ALERT_BASE_HI 0x0084u
#define MW_REG_ALERT_SIZE_LOG2 0x0088u
#define MW_REG_ALERT_PROD 0x008Cu
#define MW_REG_ALERT_CONS 0x0090u
#define MW_REG_IRQ_COUNT 0x0094u
#define MW_REG_IRQ_TIMER 0x0098u
#define MW_REG_IRQ_STATUS 0x009Cu
#define MW_REG_IRQ_ENABLE 0x00A0u

/* Host mirror ring */
#define MW_REG_MIRROR_BASE_LO 0x00C0u
#define MW_REG_MIRROR_BASE_HI 0x00C4u
#define MW_REG_MIRROR_SIZE_LOG2 0x00C8u
#define MW_REG_MIRROR_PROD 0x00CCu
#define MW_REG_MIRROR_CONS 0x00D0u

/* Indirect table access */
#define MW_REG_TBL_SELECT 0x0100u
#define MW_REG_TBL_ADDR 0x0104u
#define MW_REG_TBL_COMMAND 0x0108u
#define MW_REG_TBL_DATA0 0x0140u
#define MW_TBL_DATA_WORDS 16u

/* Event counters */
#define MW_REG_COUNTER_BASE 0x1000u

/* Status bits */
#define MW_STATUS_INIT_DONE 0u
#define MW_STATUS_SWAP_PENDING 1u
#define MW_STATUS_ACTIVE_BANK 2u

/* Control bits */
#define MW_CONTROL_SWAP 0u
#define MW_CONTROL_COUNTER_CLEAR 1u

/* Interrupt bits of MW_REG_IRQ_STATUS and MW_REG_IRQ_ENABLE */
#define MW_IRQ_ALERT 0u
#define MW_IRQ_MIRROR 1u
#define MW_IRQ_SWAP 2u

/* Event counter indices */
#define MW_EVT_PRS_FRAME 0u
#define MW_EVT_PRS_MAC_ERR 1u
#define MW_EVT_PRS_TRUNC 2u
#define MW_EVT_PRS_OVERSIZE 3u
#define MW_EVT_PRS_RUNT 4u
#define MW_EVT_PRS_PARSE_ERR 5u
#define MW_EVT_PRS_HDR_LONG 6u
#define MW_EVT_PRS_NONFLOW 7u
#define MW_EVT_HCL_HDR_OVF 8u
#define MW_EVT_HCL_HO_MATCH 9u
#define MW_EVT_FLW_HIT 10u
#define MW_EVT_FLW_MISS 11u
#define MW_EVT_FLW_NEW 12u
#define MW_EVT_FLW_TABLE_FULL 13u
#define MW_EVT_FLW_EVICT 14u
#define MW_EVT_FLW_PARK 15u
#define MW_EVT_FLW_DRAM_ERR 16u
#define MW_EVT_FLW_STASH 17u
#define MW_EVT_TRO_INORDER 18u
#define MW_EVT_TRO_RETRANS 19u
#define MW_EVT_TRO_ANOMALY 20u
#define MW_EVT_TRO_OOO 21u
#define MW_EVT_TRO_FAIL_OPEN 22u
#define MW_EVT_TRO_FAIL_CLOSED 23u
#define MW_EVT_TRO_RST 24u
#define MW_EVT_TRO_DROP_SEQ 25u
#define MW_EVT_PBF_RSV_WAIT 26u
#define MW_EVT_PBF_REINJ 27u
#define MW_EVT_ANC_CANDIDATE 28u
#define MW_EVT_ANC_STALL 29u
#define MW_EVT_VER_MATCH 30u
#define MW_EVT_VER_FALSE 31u
#define MW_EVT_VER_CHAIN_OVF 32u
#define MW_EVT_VER_CUT 33u
#define MW_EVT_RUL_EVENT 34u
#define MW_EVT_RUL_CHECK 35u
#define MW_EVT_RUL_MATCH 36u
#define MW_EVT_RUL_SET_OVF 37u
#define MW_EVT_VDT_PASS 38u
#define MW_EVT_VDT_DROP_RULE 39u
#define MW_EVT_VDT_DROP_BLOCKED 40u
#define MW_EVT_VDT_DROP_FRAME 41u
#define MW_EVT_VDT_DROP_PARSE 42u
#define MW_EVT_VDT_DROP_FAIL 43u
#define MW_EVT_VDT_ALERT 44u
#define MW_EVT_VDT_MIRROR 45u
#define MW_EVT_HIF_ALERT 46u
#define MW_EVT_HIF_ALERT_DROP 47u
#define MW_EVT_HIF_MIRROR 48u
#define MW_EVT_HIF_MIRROR_DROP 49u
#define MW_EVT_MEM_READ 50u
#define MW_EVT_MEM_WRITE 51u
#define MW_EVT_MEM_READ_ERR 52u
#define MW_EVT_MEM_WRITE_ERR 53u
#define MW_EVT_VDT_DROP_TCP 54u
#define MW_EVT_CSR_SWAP 88u
#define MW_EVT_CSR_SWAP_REFUSED 89u
#define MW_EVT_COUNT 128u
#define MW_COUNTER(index) (MW_REG_COUNTER_BASE + 8u * (index))

/* Table identifiers for MW_REG_TBL_SELECT */
#define MW_TBL_HCL_BOUND 0x01u
#define MW_TBL_HCL_VECTOR 0x02u
#define MW_TBL_HCL_STRIDE 0x03u
#define MW_TBL_HCL_ACTION 0x04u
#define MW_TBL_HCL_GROUP 0x05u
#define MW_TBL_ANC_BLOOM 0x10u
#define MW_TBL_VER_INDEX 0x18u
#define MW_TBL_VER_NODE 0x19u
#define MW_TBL_VER_QUAL 0x1Au
#define MW_TBL_RUL_CONTENT 0x20u
#define MW_TBL_RUL_LIST 0x21u
#define MW_TBL_RUL_RULE 0x22u
#define MW_TBL_RUL_MOD 0x23u
#define MW_TBL_RUL_SHARED 0x24u

#endif
