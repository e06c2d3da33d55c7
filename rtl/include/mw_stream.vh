// Record stream between units: control lane, START and END fields, side lanes

// Each includer uses only some of these constants
/* verilator lint_off UNUSEDPARAM */
// Control lane
localparam integer REC_TYPE_W = 3;
localparam integer REC_SLOT_W = 13;
localparam integer REC_FLOW_W = 24;
localparam integer REC_TAG_W = 8;
localparam integer REC_DATA_W = 1024;

// Record types
localparam [REC_TYPE_W-1:0] REC_START = 3'd0;
localparam [REC_TYPE_W-1:0] REC_END = 3'd1;
localparam [REC_TYPE_W-1:0] REC_FILL = 3'd2;
localparam [REC_TYPE_W-1:0] REC_EVICT = 3'd3;
localparam [REC_TYPE_W-1:0] REC_FLUSH = 3'd4;

// START fields, written by mw_prs
localparam integer ST_HANDLE_LSB = 0;
localparam integer ST_HANDLE_W = 12;
localparam integer ST_CELLS_LSB = 12;
localparam integer ST_CELLS_W = 6;
localparam integer ST_REINJ_LSB = 18;
localparam integer ST_EPOCH_LSB = 19;
localparam integer ST_EPOCH_W = 8;
localparam integer ST_PSTAT_LSB = 27;
localparam integer ST_PSTAT_W = 3;
localparam integer ST_FLOWPKT_LSB = 30;
localparam integer ST_IP_VALID_LSB = 31;
localparam integer ST_KEY_LSB = 32;
localparam integer ST_KEY_W = 297;
localparam integer ST_SRC_IP_LSB = 32;
localparam integer ST_DST_IP_LSB = 160;
localparam integer ST_SPORT_LSB = 288;
localparam integer ST_DPORT_LSB = 304;
localparam integer ST_PROTO_LSB = 320;
localparam integer ST_IPV6_LSB = 328;
localparam integer ST_FRAME_LEN_LSB = 336;
localparam integer ST_FRAME_LEN_W = 16;
localparam integer ST_PAY_OFF_LSB = 352;
localparam integer ST_PAY_OFF_W = 9;
localparam integer ST_PAY_LEN_LSB = 361;
localparam integer ST_PAY_LEN_W = 17;
localparam integer ST_HASH1_LSB = 384;
localparam integer ST_HASH2_LSB = 416;
localparam integer ST_TCP_SEQ_LSB = 448;
localparam integer ST_TCP_FLAGS_LSB = 480;

// START fields, written by mw_hcl
localparam integer ST_HDR_CNT_LSB = 488;
localparam integer ST_HDR_CNT_W = 5;
localparam integer ST_HDR_OVF_LSB = 493;
localparam integer ST_HO_ACT_LSB = 494;
localparam integer ST_HO_RULE_LSB = 498;
localparam integer ST_HO_VALID_LSB = 510;
localparam integer ST_HDR_GROUP_LSB = 512;
localparam integer ST_HDR_IDS_LSB = 520;
localparam integer ST_HDR_IDS_W = 192;

// START fields, written by mw_flw
localparam integer ST_FLW_STAT_LSB = 712;
localparam integer ST_FLW_STAT_W = 3;

// START fields, written by mw_tro
localparam integer ST_TRO_ACT_LSB = 716;
localparam integer ST_TRO_ACT_W = 3;
localparam integer ST_TRO_DISC_LSB = 719;
localparam integer ST_TRO_ANOM_LSB = 720;
localparam integer ST_TRO_REASON_LSB = 721;
localparam integer ST_TRO_REASON_W = 4;
localparam integer ST_SCAN_OFF_LSB = 725;
localparam integer ST_SCAN_LEN_LSB = 739;
localparam integer ST_STREAM_OFF_LSB = 753;
localparam integer ST_NEWFLOW_LSB = 785;
localparam integer ST_EPOCH_CHG_LSB = 786;
localparam integer ST_TRO_SPLIT_LSB = 787;
localparam integer ST_TRO_COPY_LSB = 788;

// END fields
localparam integer EN_HANDLE_LSB = 0;
localparam integer EN_CELLS_LSB = 12;
localparam integer EN_STATUS_LSB = 18;
localparam integer EN_STATUS_W = 3;
localparam integer EN_FRAME_LEN_LSB = 21;
localparam integer EN_FRAME_LEN_W = 14;
localparam integer EN_VER_CHAIN_OVF_LSB = 35;
localparam integer EN_VER_CUT_LSB = 36;
localparam integer EN_RUL_ACT_LSB = 40;
localparam integer EN_RUL_RULE_LSB = 44;
localparam integer EN_RUL_RULE_W = 15;
localparam integer EN_RUL_VALID_LSB = 59;
localparam integer EN_RUL_SET_OVF_LSB = 60;
localparam integer EN_RUL_ALERT_VALID_LSB = 61;
localparam integer EN_RUL_STATIC_LSB = 62;
localparam integer EN_RUL_ALERT_RULE_LSB = 64;
localparam integer EN_STREAM_END_LSB = 80;

// FLUSH fields
localparam integer FL_KIND_LSB = 0;
localparam integer FL_KIND_W = 2;
localparam [FL_KIND_W-1:0] FLUSH_HOLD_TIMEOUT = 2'd0;
localparam [FL_KIND_W-1:0] FLUSH_AGING = 2'd1;

// mw_tro to mw_flw decision channel, one message a cycle and no backpressure
localparam integer DRAIN_KIND_W = 2;
localparam [DRAIN_KIND_W-1:0] DRAIN_PASS = 2'd0;
localparam [DRAIN_KIND_W-1:0] DRAIN_MARK = 2'd1;
localparam [DRAIN_KIND_W-1:0] DRAIN_END = 2'd2;

// Common widths
localparam integer HANDLE_W = 12;
localparam integer CELLS_W = 6;
localparam integer LEN_W = 14;
localparam integer SEQ_W = 32;
localparam integer HASH_W = 32;
localparam integer KEY_W = 297;
localparam integer HDR_ID_W = 12;
localparam integer HDR_LIST_N = 16;
localparam integer RULE_ID_W = 15;
localparam integer CONTENT_ID_W = 14;
localparam integer GROUP_W = 4;
localparam integer EPOCH_W = 8;

// Parse status
localparam [ST_PSTAT_W-1:0] PSTAT_OK = 3'd0;
localparam [ST_PSTAT_W-1:0] PSTAT_NONFLOW = 3'd1;
localparam [ST_PSTAT_W-1:0] PSTAT_PARSE_ERR = 3'd2;
localparam [ST_PSTAT_W-1:0] PSTAT_HDR_LONG = 3'd3;

// Frame status at END
localparam [EN_STATUS_W-1:0] FSTAT_GOOD = 3'd0;
localparam [EN_STATUS_W-1:0] FSTAT_MAC_ERR = 3'd1;
localparam [EN_STATUS_W-1:0] FSTAT_TRUNC = 3'd2;
localparam [EN_STATUS_W-1:0] FSTAT_OVERSIZE = 3'd3;
localparam [EN_STATUS_W-1:0] FSTAT_RUNT = 3'd4;
// Held frame with a DRAM error on a re-injection read beat after its header
localparam [EN_STATUS_W-1:0] FSTAT_LOST = 3'd5;

// Flow lookup status
localparam [ST_FLW_STAT_W-1:0] FLW_HIT = 3'd0;
localparam [ST_FLW_STAT_W-1:0] FLW_FILLED = 3'd1;
localparam [ST_FLW_STAT_W-1:0] FLW_NEW = 3'd2;
localparam [ST_FLW_STAT_W-1:0] FLW_FULL = 3'd3;
localparam [ST_FLW_STAT_W-1:0] FLW_DRAM_ERR = 3'd4;
localparam [ST_FLW_STAT_W-1:0] FLW_NONE = 3'd5;

// TCP ordering decision
localparam [ST_TRO_ACT_W-1:0] TRO_SCAN = 3'd0;
localparam [ST_TRO_ACT_W-1:0] TRO_NOSCAN = 3'd1;
localparam [ST_TRO_ACT_W-1:0] TRO_DROP = 3'd2;
localparam [ST_TRO_ACT_W-1:0] TRO_HOLD = 3'd3;

// Drop reasons from mw_tro
localparam [ST_TRO_REASON_W-1:0] TRO_RSN_NONE = 4'd0;
localparam [ST_TRO_REASON_W-1:0] TRO_RSN_OOO = 4'd1;
localparam [ST_TRO_REASON_W-1:0] TRO_RSN_DROP_SEQ = 4'd2;
localparam [ST_TRO_REASON_W-1:0] TRO_RSN_TABLE_FULL = 4'd3;
localparam [ST_TRO_REASON_W-1:0] TRO_RSN_DRAM_ERR = 4'd4;
localparam [ST_TRO_REASON_W-1:0] TRO_RSN_NO_FLOW_STATE = 4'd5;
localparam [ST_TRO_REASON_W-1:0] TRO_RSN_HELD_COPY = 4'd6;

// Rule actions: verdict in [1:0], alert and mirror flags above
localparam integer ACT_W = 4;
localparam [1:0] VERDICT_PASS = 2'd0;
localparam [1:0] VERDICT_DROP = 2'd1;
localparam [1:0] VERDICT_BLOCK = 2'd2;
localparam integer ACT_ALERT_BIT = 2;
localparam integer ACT_MIRROR_BIT = 3;

// Payload lane, mw_anc to mw_ver
localparam integer PL_BYTES_LSB = 0;
localparam integer PL_BYTES_W = 256;
localparam integer PL_COUNT_LSB = 256;
localparam integer PL_COUNT_W = 6;
localparam integer PL_OFF_LSB = 262;
localparam integer PL_HITS_LSB = 294;
localparam integer PL_HITS_W = 96;
localparam integer PL_TAIL_LSB = 390;
localparam integer PL_LAST_LSB = 391;
localparam integer PL_W = 392;

// Match lane, mw_ver to mw_rul
localparam integer MT_CONTENT_LSB = 0;
localparam integer MT_END_OFF_LSB = 14;
localparam integer MT_W = 46;
/* verilator lint_on UNUSEDPARAM */
