// Context beats of the miss handlers, the FILL token and the FLUSH token of a flush handler
//
// A flush handler that brought its flow in sends a FLUSH right behind its FILL, from the same
// register, so nothing of the flow can enter the stream between the two. A flush handler that
// found no flow sends the FLUSH alone, with slot 0.
module mw_flw_fill (
    clk,
    rst_n,
    beat_valid,
    beat_handler,
    beat_second,
    beat_data,
    read_valid,
    read_handler,
    read_slot,
    read_flow,
    read_epoch,
    read_found,
    read_flush,
    read_none,
    copy_read,
    copy_data,
    key_data,
    tick,
    fill_loading,
    fill_valid,
    fill_ready,
    fill_slot,
    fill_flow,
    fill_handler,
    fill_data,
    fill_epoch,
    fill_tick,
    fill_new,
    fill_has_set,
    fill_closed,
    fill_flush,
    fill_none,
    fill_last
);
  parameter integer HANDLERS = 64;

  `include "mw_stream.vh"
  `include "mw_ctx.vh"
  `include "mw_mem_if.vh"

  localparam integer H_W = (HANDLERS > 1) ? $clog2(HANDLERS) : 1;
  localparam integer IX_W = REC_FLOW_W;

  input wire clk;
  input wire rst_n;

  // Context beats read by the handlers
  input wire beat_valid;
  input wire [H_W-1:0] beat_handler;
  input wire beat_second;
  input wire [CTX_BEAT_W-1:0] beat_data;

  // Handler whose FILL is loaded, one cycle before the key and the beats arrive
  input wire read_valid;
  input wire [H_W-1:0] read_handler;
  input wire [REC_SLOT_W-1:0] read_slot;
  input wire [IX_W-1:0] read_flow;
  input wire [EPOCH_W-1:0] read_epoch;
  input wire read_found;
  input wire read_flush;
  input wire read_none;

  // Context of a stash flow that moves back, read for its copy to the new flow index
  input wire copy_read;
  output wire [CTX_W-1:0] copy_data;
  input wire [KEY_W-1:0] key_data;
  input wire [15:0] tick;

  // FILL token
  output reg fill_loading;
  output reg fill_valid;
  input wire fill_ready;
  output reg [REC_SLOT_W-1:0] fill_slot;
  output reg [IX_W-1:0] fill_flow;
  output reg [H_W-1:0] fill_handler;
  output reg [CTX_W-1:0] fill_data;
  output reg [EPOCH_W-1:0] fill_epoch;
  output reg [CX_TICK_W-1:0] fill_tick;
  output reg fill_new;
  output reg fill_has_set;
  output reg fill_closed;
  output reg fill_flush;
  output reg fill_none;
  output wire fill_last;

  // Context beats
  wire [CTX_BEAT_W-1:0] ctx_static_data;
  wire [CTX_BEAT_W-1:0] ctx_volatile_data;

  mw_ram_1r1w #(
      .WIDTH (CTX_BEAT_W),
      .DEPTH (HANDLERS),
      .ADDR_W(H_W)
  ) u_ctx_static_ram (
      .clk    (clk),
      .rd_en  (read_valid || copy_read),
      .rd_addr(read_handler),
      .rd_data(ctx_static_data),
      .wr_en  (beat_valid && !beat_second),
      .wr_addr(beat_handler),
      .wr_data(beat_data)
  );

  mw_ram_1r1w #(
      .WIDTH (CTX_BEAT_W),
      .DEPTH (HANDLERS),
      .ADDR_W(H_W)
  ) u_ctx_volatile_ram (
      .clk    (clk),
      .rd_en  (read_valid || copy_read),
      .rd_addr(read_handler),
      .rd_data(ctx_volatile_data),
      .wr_en  (beat_valid && beat_second),
      .wr_addr(beat_handler),
      .wr_data(beat_data)
  );

  // Handler fields, taken with the RAM reads
  reg [H_W-1:0] load_handler;
  reg [REC_SLOT_W-1:0] load_slot;
  reg [IX_W-1:0] load_flow;
  reg [EPOCH_W-1:0] load_epoch;
  reg load_found;
  reg load_flush;
  reg load_none;
  reg flush_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_loading <= 1'b0;
      load_handler <= {H_W{1'b0}};
    end else begin
      fill_loading <= read_valid;
      load_handler <= read_handler;
    end
  end

  always @(posedge clk) begin
    if (read_valid) begin
      load_slot  <= read_slot;
      load_flow  <= read_flow;
      load_epoch <= read_epoch;
      load_found <= read_found;
      load_flush <= read_flush;
      load_none  <= read_none;
    end
  end

  // Context of a new flow
  reg [CTX_W-1:0] new_context;
  always @* begin
    new_context = {CTX_W{1'b0}};
    new_context[CX_KEY_LSB+:KEY_W] = key_data;
    new_context[CX_VALID_LSB] = 1'b1;
    new_context[CX_EPOCH_LSB+:EPOCH_W] = load_epoch;
    new_context[CX_TICK_LSB+:CX_TICK_W] = tick;
  end

  wire [CTX_W-1:0] found_context = {ctx_volatile_data, ctx_static_data};
  assign copy_data = found_context;

  // FILL register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_valid <= 1'b0;
      fill_slot <= {REC_SLOT_W{1'b0}};
      fill_flow <= {IX_W{1'b0}};
      fill_handler <= {H_W{1'b0}};
      fill_epoch <= {EPOCH_W{1'b0}};
      fill_tick <= {CX_TICK_W{1'b0}};
      fill_new <= 1'b0;
      fill_has_set <= 1'b0;
      fill_closed <= 1'b0;
      fill_flush <= 1'b0;
      fill_none <= 1'b0;
      flush_next <= 1'b0;
    end else begin
      if (fill_valid && fill_ready) begin
        fill_valid <= !fill_last;
        fill_flush <= 1'b1;
        flush_next <= 1'b0;
      end
      if (fill_loading) begin
        fill_valid <= 1'b1;
        fill_flush <= load_none;
        fill_none <= load_none;
        flush_next <= load_flush && !load_none;
        fill_slot <= load_none ? {REC_SLOT_W{1'b0}} : load_slot;
        fill_flow <= load_flow;
        fill_handler <= load_handler;
        fill_new <= !load_found;
        fill_has_set <= load_found &&
            (ctx_volatile_data[CX_SET_CNT_LSB-CTX_BEAT_W+:CX_SET_CNT_W] != {CX_SET_CNT_W{1'b0}});
        fill_closed <= load_found &&
            ((ctx_volatile_data[CX_TCP_STATE_LSB-CTX_BEAT_W+:CX_TCP_STATE_W] == TCP_FIN) ||
             (ctx_volatile_data[CX_TCP_STATE_LSB-CTX_BEAT_W+:CX_TCP_STATE_W] == TCP_RST));
        fill_epoch <= load_found ? ctx_static_data[CX_EPOCH_LSB+:EPOCH_W] : load_epoch;
        // A miss is activity of its flow, and a FLUSH is not, so only the flush handler's FILL
        // keeps the tick from DRAM
        fill_tick <= (load_found && load_flush) ? ctx_volatile_data[CX_TICK_LSB-CTX_BEAT_W+:CX_TICK_W] :
            tick;
      end
    end
  end

  assign fill_last = fill_flush || !flush_next;

  always @(posedge clk) begin
    if (fill_loading) begin
      fill_data <= load_found ? found_context : new_context;
    end
  end

endmodule
