// Rule processor slot image and internal widths

// Each includer uses only some of these constants
/* verilator lint_off UNUSEDPARAM */
// Slot slice, kept per cache slot
localparam integer SL_GROUP_LSB = 0;
localparam integer SL_HDR_CNT_LSB = 4;
localparam integer SL_HDR_OVF_LSB = 9;
localparam integer SL_HDR_IDS_LSB = 10;
localparam integer SL_LISTED_LSB = 202;
localparam integer SL_SET_CNT_LSB = 203;
localparam integer SL_DIRTY_LSB = 209;
localparam integer SL_DIRTY_W = 4;
localparam integer SL_WRAPPED_LSB = 213;
localparam integer SL_HIGH_LSB = 214;
localparam integer RUL_SLICE_W = 215;

// Matched set: four lines of eight entries
localparam integer RUL_SET_LINES = 4;
localparam integer RUL_LINE_W = 368;
localparam integer RUL_SET_W = 1472;
/* verilator lint_on UNUSEDPARAM */
