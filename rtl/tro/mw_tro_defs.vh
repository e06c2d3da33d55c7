// mw_tro slice word, event bits and record fields (after mw_stream.vh and mw_ctx.vh)

// Each includer uses only some of these constants
/* verilator lint_off UNUSEDPARAM */

// Slice word: TCP fields as in the context, then the held fields, the owed
// marks, the epoch of the last decided packet and the stale mark
localparam integer TCP_LSB = CX_TCP_STATE_LSB;
localparam integer TCP_W = CX_ANOM_LSB + 1 - CX_TCP_STATE_LSB;
localparam integer HOLD_LSB = CX_HELD_VALID_LSB;
localparam integer HOLD_W = CX_HELD_CNT_LSB + CX_HELD_CNT_W - CX_HELD_VALID_LSB;
localparam integer OWED_LSB = CX_HELD_OWED_LSB;
localparam integer OWED_W = CX_HELD_OWED_W;
localparam integer HELD_ALL_W = HOLD_W + OWED_W;
localparam integer SLICE_W = TCP_W + HELD_ALL_W + EPOCH_W + 1;
localparam integer SL_STATE = CX_TCP_STATE_LSB - TCP_LSB;
localparam integer SL_SEQ_VALID = CX_SEQ_VALID_LSB - TCP_LSB;
localparam integer SL_NEXT = CX_NEXT_SEQ_LSB - TCP_LSB;
localparam integer SL_BASE = CX_BASE_SEQ_LSB - TCP_LSB;
localparam integer SL_ANOM = CX_ANOM_LSB - TCP_LSB;
localparam integer SL_HELD_VALID = TCP_W + CX_HELD_VALID_LSB - HOLD_LSB;
localparam integer SL_HELD_IDX = TCP_W + CX_HELD_IDX_LSB - HOLD_LSB;
localparam integer SL_HOLD_TICK = TCP_W + CX_HOLD_TICK_LSB - HOLD_LSB;
localparam integer SL_HELD_E = TCP_W + CX_HELD_LSB - HOLD_LSB;
localparam integer SL_HELD_CNT = TCP_W + CX_HELD_CNT_LSB - HOLD_LSB;
localparam integer SL_OWED = TCP_W + HOLD_W;
localparam integer SL_EPOCH = TCP_W + HELD_ALL_W;
localparam integer SL_STALE = SL_EPOCH + EPOCH_W;
localparam integer HELD_E_W = CX_HELD_ENTRY_W;
localparam integer HELD_IDX_W = CX_HELD_IDX_W;
localparam integer HELD_SLOT_W = HELD_IDX_W + 2;

// Payload length as mw_prs writes it; a good frame never needs more than LEN_W bits
localparam integer PAY_LEN_W = 17;

localparam [7:0] PROTO_TCP = 8'd6;
localparam integer FLAG_FIN = 0;
localparam integer FLAG_SYN = 1;
localparam integer FLAG_RST = 2;

// Event bits
localparam integer EV_INORDER = 0;
localparam integer EV_RETRANS = 1;
localparam integer EV_ANOMALY = 2;
localparam integer EV_OOO = 3;
localparam integer EV_FAIL_OPEN = 4;
localparam integer EV_FAIL_CLOSED = 5;
localparam integer EV_RST = 6;

// Hold event bits decided with the packet
localparam integer HEV_HELD = 0;
localparam integer HEV_OVERFLOW = 1;
localparam integer HEV_HELD_DROP = 2;
localparam integer HEV_HELD_COPY = 3;
localparam integer HEV_W = 4;

// Stage-2 results that depend on one candidate slice, packed so that the
// forward can pick them after they are computed
localparam integer AH_INIT = 0;
localparam integer AH_START_DIFF = 1;
localparam integer AH_END_DIFF = AH_START_DIFF + SEQ_W;
localparam integer AH_FIRST_OFF = AH_END_DIFF + 16;
localparam integer AH_NEXT_OFF = AH_FIRST_OFF + SEQ_W;
localparam integer AH_IN_ORDER = AH_NEXT_OFF + SEQ_W;
localparam integer AH_END_AFTER = AH_IN_ORDER + 1;
localparam integer AH_WINDOW = AH_END_AFTER + 1;
localparam integer AH_TRIM = AH_WINDOW + 1;
localparam integer AH_FROM_NEXT = AH_TRIM + LEN_W;
localparam integer AH_NEAR = AH_FROM_NEXT + 1;
localparam integer AH_NEW_BYTES = AH_NEAR + 1;
localparam integer AH_USED = AH_NEW_BYTES + LEN_W;
localparam integer AH_VALID = AH_USED + 4;
localparam integer AH_DIST = AH_VALID + 4;
localparam integer AH_ENDS = AH_DIST + 64;
localparam integer AH_CLOSER = AH_ENDS + 68;
localparam integer AH_LONGER = AH_CLOSER + 16;
localparam integer AH_JOINS = AH_LONGER + 16;
localparam integer AHEAD_W = AH_JOINS + 16;

localparam integer REC_W = REC_TYPE_W + REC_SLOT_W + REC_FLOW_W + REC_TAG_W + REC_DATA_W;
/* verilator lint_on UNUSEDPARAM */
