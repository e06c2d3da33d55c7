// Anchor scanner internal entry formats, included after mw_stream.vh

// Each includer uses only some of these constants
/* verilator lint_off UNUSEDPARAM */
localparam integer ANC_POS_W = 16;
localparam integer ANC_CELLNUM_W = 6;
localparam integer ANC_TAIL_BYTES = 15;
localparam integer ANC_BEAT_BYTES = 32;

// Read bookkeeping of one cell: chunk range, bytes in the last chunk, packet ends
localparam integer ANC_META_SKIP = 0;
localparam integer ANC_META_FIRST = 1;
localparam integer ANC_META_LAST = 2;
localparam integer ANC_META_CFIRST_LSB = 3;
localparam integer ANC_META_CLAST_LSB = 6;
localparam integer ANC_META_HI_LSB = 9;
localparam integer ANC_META_SHIFT_LSB = 15;
localparam integer ANC_META_W = 20;

// Cell queue entry: cell bytes, then the bookkeeping
localparam integer ANC_CELL_META_LSB = 2048;
localparam integer ANC_CELL_ENTRY_W = 2068;

// Payload beat from the aligner
localparam integer ANC_BEAT_BYTES_LSB = 0;
localparam integer ANC_BEAT_COUNT_LSB = 256;
localparam integer ANC_BEAT_LAST_LSB = 262;
localparam integer ANC_BEAT_W = 263;

// Record entry: data, control fields, scan flag
localparam integer ANC_REC_DATA_LSB = 0;
localparam integer ANC_REC_TYPE_LSB = REC_DATA_W;
localparam integer ANC_REC_SLOT_LSB = ANC_REC_TYPE_LSB + REC_TYPE_W;
localparam integer ANC_REC_FLOW_LSB = ANC_REC_SLOT_LSB + REC_SLOT_W;
localparam integer ANC_REC_TAG_LSB = ANC_REC_FLOW_LSB + REC_FLOW_W;
localparam integer ANC_REC_SCAN_LSB = ANC_REC_TAG_LSB + REC_TAG_W;
localparam integer ANC_REC_CTL_W = ANC_REC_SCAN_LSB;
localparam integer ANC_REC_W = ANC_REC_CTL_W + 1;

// Output item: record, valid bits, lane, and history for the hash
localparam integer ANC_ITEM_CTL_VALID = ANC_REC_CTL_W;
localparam integer ANC_ITEM_LANE_VALID = ANC_REC_CTL_W + 1;
localparam integer ANC_ITEM_LANE_LSB = ANC_REC_CTL_W + 2;
localparam integer ANC_ITEM_HIST_LSB = ANC_ITEM_LANE_LSB + PL_W;
localparam integer ANC_ITEM_HIST_CNT_LSB = ANC_ITEM_HIST_LSB + 8 * ANC_TAIL_BYTES;
localparam integer ANC_OUT_W = ANC_ITEM_HIST_LSB;
localparam integer ANC_ITEM_W = ANC_ITEM_HIST_CNT_LSB + 4;
/* verilator lint_on UNUSEDPARAM */
