// Flow context, 128 bytes: static beat [511:0], volatile beat [1023:512]

// Each includer uses only some of these constants
/* verilator lint_off UNUSEDPARAM */
localparam integer CTX_W = 1024;
localparam integer CTX_BEAT_W = 512;

// Static beat
localparam integer CX_KEY_LSB = 0;
localparam integer CX_VALID_LSB = 297;
localparam integer CX_EPOCH_LSB = 298;
localparam integer CX_RGROUP_LSB = 306;
localparam integer CX_HDR_CNT_LSB = 310;
localparam integer CX_HDR_OVF_LSB = 315;
localparam integer CX_HDR_IDS_LSB = 316;
localparam integer CX_LISTED_LSB = 508;
localparam integer CX_RUL_WRAPPED_LSB = 509;
localparam integer CX_RUL_HIGH_LSB = 510;

// Volatile beat, flow state
localparam integer CX_TICK_LSB = 512;
localparam integer CX_TICK_W = 16;

// Volatile beat, TCP slice (mw_tro)
localparam integer CX_TCP_STATE_LSB = 528;
localparam integer CX_TCP_STATE_W = 3;
localparam integer CX_SEQ_VALID_LSB = 531;
localparam integer CX_NEXT_SEQ_LSB = 532;
localparam integer CX_BASE_SEQ_LSB = 564;
localparam integer CX_ANOM_LSB = 596;
localparam integer CX_HELD_VALID_LSB = 631;
localparam integer CX_HELD_IDX_LSB = 632;
localparam integer CX_HELD_IDX_W = 14;
localparam integer CX_HOLD_TICK_LSB = 646;
localparam integer CX_HELD_LSB = 662;
localparam integer CX_HELD_ENTRY_W = 30;
localparam integer CX_HELD_CNT_LSB = 782;
localparam integer CX_HELD_CNT_W = 3;

// Volatile beat, verdict slice (mw_vdt)
localparam integer CX_BLOCKED_LSB = 597;
localparam integer CX_DROP_SEQ_VALID_LSB = 598;
localparam integer CX_DROP_SEQ_LSB = 599;

// Volatile beat, tail slice (mw_anc)
localparam integer CX_TAIL_CNT_LSB = 785;
localparam integer CX_TAIL_CNT_W = 4;
localparam integer CX_TAIL_LSB = 789;
localparam integer CX_TAIL_W = 120;

// Volatile beat, chain slice (mw_ver)
localparam integer CX_CHAIN_CNT_LSB = 909;
localparam integer CX_CHAIN_CNT_W = 3;
localparam integer CX_CHAINS_LSB = 912;
localparam integer CX_CHAIN_W = 23;
localparam integer CX_CHAIN_NODE_LSB = 0;
localparam integer CX_CHAIN_NODE_W = 16;
localparam integer CX_CHAIN_DONE_LSB = 16;
localparam integer CX_CHAIN_DONE_W = 5;
localparam integer CX_CHAIN_N = 4;
localparam integer CX_CHAIN_RAW_LSB = 21;

// Volatile beat, rule slice (mw_rul)
localparam integer CX_SET_CNT_LSB = 1004;
localparam integer CX_SET_CNT_W = 6;

// Volatile beat, held entries that next has passed and that still owe a drain (mw_tro)
localparam integer CX_HELD_OWED_LSB = 1010;
localparam integer CX_HELD_OWED_W = 4;

// Volatile beat, epoch of the flow's last packet decided (mw_tro), unset in a new flow's FILL,
// and a mark for chains saved under an older epoch
localparam integer CX_TRO_EPOCH_VALID_LSB = 1014;
localparam integer CX_TRO_EPOCH_LSB = 1015;
localparam integer CX_TRO_STALE_LSB = 1023;

// TCP states
localparam [CX_TCP_STATE_W-1:0] TCP_NONE = 3'd0;
localparam [CX_TCP_STATE_W-1:0] TCP_SYN = 3'd1;
localparam [CX_TCP_STATE_W-1:0] TCP_OPEN = 3'd2;
localparam [CX_TCP_STATE_W-1:0] TCP_FIN = 3'd3;
localparam [CX_TCP_STATE_W-1:0] TCP_RST = 3'd4;
/* verilator lint_on UNUSEDPARAM */
