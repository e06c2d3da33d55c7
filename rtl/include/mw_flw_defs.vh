// Slot information fields and lookup pipeline operations of mw_flw, shared by
// mw_flw and mw_flw_lookup. The includer defines IX_W first.

// Slot information: flow index, epoch, tick, static beat differs from DRAM
localparam integer SI_FLOW = 0;
localparam integer SI_EPOCH = SI_FLOW + IX_W;
localparam integer SI_TICK = SI_EPOCH + EPOCH_W;
localparam integer SI_DIRTY = SI_TICK + CX_TICK_W;
localparam integer SI_W = SI_DIRTY + 1;

// Pipeline operations
localparam [2:0] OP_START = 3'd0;
localparam [2:0] OP_END = 3'd1;
localparam [2:0] OP_REPLAY_START = 3'd2;
localparam [2:0] OP_REPLAY_END = 3'd3;
localparam [2:0] OP_INVALIDATE = 3'd4;
localparam [2:0] OP_RETRY_START = 3'd5;
localparam [2:0] OP_RETRY_END = 3'd6;
localparam [2:0] OP_DRAIN = 3'd7;
