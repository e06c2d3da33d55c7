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
localparam [4:0] PH_IDLE = 5'd0;
localparam [4:0] PH_WAIT = 5'd1;
localparam [4:0] PH_DIR_A = 5'd2;
localparam [4:0] PH_DIR_B = 5'd3;
localparam [4:0] PH_DIR_WAIT = 5'd4;
localparam [4:0] PH_EVAL = 5'd5;
localparam [4:0] PH_CTX_REQ = 5'd6;
localparam [4:0] PH_CTX_WAIT = 5'd7;
localparam [4:0] PH_CTX_DONE = 5'd8;
localparam [4:0] PH_SET_REQ = 5'd9;
localparam [4:0] PH_SET_WAIT = 5'd10;
localparam [4:0] PH_INSERT = 5'd11;
localparam [4:0] PH_READY = 5'd12;
localparam [4:0] PH_FILL = 5'd13;
localparam [4:0] PH_DISPATCH = 5'd14;
localparam [4:0] PH_FAIL = 5'd15;
localparam [4:0] PH_FAIL_DISPATCH = 5'd16;
localparam [4:0] PH_STASH = 5'd17;
localparam [4:0] PH_STASH_WAIT = 5'd18;
localparam [4:0] PH_DRAIN = 5'd19;
localparam [4:0] PH_FLUSH_FIND = 5'd20;
localparam [4:0] PH_FLUSH_INSERT = 5'd21;
localparam [4:0] PH_AGE_NEXT = 5'd22;
localparam [4:0] PH_AGE_LINE = 5'd23;
localparam [4:0] PH_AGE_FIND = 5'd24;
localparam [4:0] PH_AGE_WRITE = 5'd25;
localparam [4:0] PH_MOVE_SEARCH = 5'd26;
localparam [4:0] PH_MOVE_WAIT = 5'd27;
localparam [4:0] PH_MOVE_FIND = 5'd28;
localparam [4:0] PH_MOVE_COPY = 5'd29;
localparam [4:0] PH_MOVE_COPY_B = 5'd30;
/* verilator lint_on UNUSEDPARAM */
