// Slot information fields, lookup pipeline operations and miss handler phases of mw_flw.
// The includer defines IX_W first.

// Each includer uses only some of these constants
/* verilator lint_off UNUSEDPARAM */

// Slot information: flow index, epoch, tick, static beat differs from DRAM, filled by a
// FLUSH with no packet since, and FIN or RST seen
localparam integer SI_FLOW = 0;
localparam integer SI_EPOCH = SI_FLOW + IX_W;
localparam integer SI_TICK = SI_EPOCH + EPOCH_W;
localparam integer SI_DIRTY = SI_TICK + CX_TICK_W;
localparam integer SI_FRESH = SI_DIRTY + 1;
localparam integer SI_CLOSED = SI_FRESH + 1;
localparam integer SI_W = SI_CLOSED + 1;

// Pipeline operations
localparam integer OP_W = 4;
localparam [OP_W-1:0] OP_START = 4'd0;
localparam [OP_W-1:0] OP_END = 4'd1;
localparam [OP_W-1:0] OP_REPLAY_START = 4'd2;
localparam [OP_W-1:0] OP_REPLAY_END = 4'd3;
localparam [OP_W-1:0] OP_INVALIDATE = 4'd4;
localparam [OP_W-1:0] OP_RETRY_START = 4'd5;
localparam [OP_W-1:0] OP_RETRY_END = 4'd6;
localparam [OP_W-1:0] OP_DRAIN = 4'd7;
localparam [OP_W-1:0] OP_FLUSH_FIND = 4'd8;
localparam [OP_W-1:0] OP_FLUSH_INSERT = 4'd9;
localparam [OP_W-1:0] OP_AGE = 4'd10;

// Miss handler phases
localparam [5:0] PH_IDLE = 6'd0;
localparam [5:0] PH_WAIT = 6'd1;
localparam [5:0] PH_DIR_A = 6'd2;
localparam [5:0] PH_DIR_B = 6'd3;
localparam [5:0] PH_DIR_WAIT = 6'd4;
localparam [5:0] PH_EVAL = 6'd5;
localparam [5:0] PH_CTX_REQ = 6'd6;
localparam [5:0] PH_CTX_WAIT = 6'd7;
localparam [5:0] PH_CTX_DONE = 6'd8;
localparam [5:0] PH_SET_REQ = 6'd9;
localparam [5:0] PH_SET_WAIT = 6'd10;
localparam [5:0] PH_INSERT = 6'd11;
localparam [5:0] PH_READY = 6'd12;
localparam [5:0] PH_FILL = 6'd13;
localparam [5:0] PH_DISPATCH = 6'd14;
localparam [5:0] PH_FAIL = 6'd15;
localparam [5:0] PH_FAIL_DISPATCH = 6'd16;
localparam [5:0] PH_STASH = 6'd17;
localparam [5:0] PH_STASH_WAIT = 6'd18;
localparam [5:0] PH_DRAIN = 6'd19;
localparam [5:0] PH_FLUSH_FIND = 6'd20;
localparam [5:0] PH_FLUSH_INSERT = 6'd21;
localparam [5:0] PH_AGE_NEXT = 6'd22;
localparam [5:0] PH_AGE_LINE = 6'd23;
localparam [5:0] PH_AGE_FIND = 6'd24;
localparam [5:0] PH_AGE_WRITE = 6'd25;
localparam [5:0] PH_MOVE_SEARCH = 6'd26;
localparam [5:0] PH_MOVE_WAIT = 6'd27;
localparam [5:0] PH_MOVE_FIND = 6'd28;
localparam [5:0] PH_MOVE_COPY = 6'd29;
localparam [5:0] PH_MOVE_COPY_B = 6'd30;
localparam [5:0] PH_RELOC_PICK = 6'd31;
localparam [5:0] PH_RELOC_CHECK = 6'd32;
localparam [5:0] PH_RELOC_DIR = 6'd33;
localparam [5:0] PH_RELOC_DIR_WAIT = 6'd34;
localparam [5:0] PH_RELOC_PROBE = 6'd35;
localparam [5:0] PH_RELOC_COPY = 6'd36;
localparam [5:0] PH_RELOC_COPY_B = 6'd37;
localparam [5:0] PH_RELOC_LINE = 6'd38;
localparam [5:0] PH_RELOC_LINE_B = 6'd39;
localparam [5:0] PH_RELOC_WAIT = 6'd40;
localparam integer PH_W = 6;

// Directory line beyond the ways and the overflow mark: the other bucket of each way, and
// a mark per way that the other bucket is recorded
localparam integer DIR_OTHER_LSB = 177;
localparam integer DIR_OTHER_W = 22;
localparam integer DIR_RECORDED_LSB = 265;
localparam integer DIR_LINE_W = 269;
/* verilator lint_on UNUSEDPARAM */
