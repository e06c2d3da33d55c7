// FLUSH requests from mw_tro: one in service at a time, served by a miss handler
//
// A request is taken only while none is in service and stays in service until its FLUSH
// record has left mw_flw. It asks for a handler, and again if the handler had to give its
// bucket back, in which case the new handler waits behind the ones that hold the bucket. The
// handler's pipeline operations enter between packets, one at a time.
module mw_flw_flush (
    clk,
    rst_n,
    running,
    flush_valid,
    flush_ready,
    flush_flow,
    flush_kind,
    request_flow,
    request_kind,
    alloc_req,
    alloc_take,
    retry,
    op_valid,
    op_ready,
    op_take,
    op_done,
    record_sent
);
  `include "mw_stream.vh"

  input wire clk;
  input wire rst_n;
  input wire running;

  // Requests from mw_tro
  input wire flush_valid;
  output wire flush_ready;
  input wire [REC_FLOW_W-1:0] flush_flow;
  input wire [FL_KIND_W-1:0] flush_kind;
  output reg [REC_FLOW_W-1:0] request_flow;
  output reg [FL_KIND_W-1:0] request_kind;

  // Handler allocation, and a new one after a handler gave its bucket back
  output reg alloc_req;
  input wire alloc_take;
  input wire retry;

  // Pipeline operations of the handler
  input wire op_valid;
  output wire op_ready;
  input wire op_take;
  input wire op_done;

  input wire record_sent;

  reg busy;
  reg op_busy;

  assign flush_ready = running && !busy;
  assign op_ready = op_valid && !op_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      alloc_req <= 1'b0;
      op_busy <= 1'b0;
      request_flow <= {REC_FLOW_W{1'b0}};
      request_kind <= FLUSH_HOLD_TIMEOUT;
    end else begin
      if (record_sent) begin
        busy <= 1'b0;
      end
      if (flush_valid && flush_ready) begin
        busy <= 1'b1;
        alloc_req <= 1'b1;
        request_flow <= flush_flow;
        request_kind <= flush_kind;
      end else if (alloc_take) begin
        alloc_req <= 1'b0;
      end else if (retry) begin
        alloc_req <= 1'b1;
      end

      if (op_take) begin
        op_busy <= 1'b1;
      end else if (op_done) begin
        op_busy <= 1'b0;
      end
    end
  end

endmodule
