// Slot information fields and lookup pipeline operations of mw_flw, shared by
// mw_flw and mw_flw_lookup. The includer defines IX_W first.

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
