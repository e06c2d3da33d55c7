// Flop-based first-word-fall-through FIFO
module mw_fifo #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 4,
    parameter integer CNT_W = 3
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             wr_valid,
    output wire             wr_ready,
    input  wire [WIDTH-1:0] wr_data,
    output wire             rd_valid,
    input  wire             rd_ready,
    output wire [WIDTH-1:0] rd_data,
    output reg  [CNT_W-1:0] count
);

  localparam integer PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer DEPTH_LAST = DEPTH - 1;
  localparam [PTR_W-1:0] PTR_LAST = DEPTH_LAST[PTR_W-1:0];
  localparam [CNT_W-1:0] COUNT_FULL = DEPTH[CNT_W-1:0];
  localparam [CNT_W-1:0] COUNT_ONE = 1;
  localparam [PTR_W-1:0] PTR_ONE = 1;

  wire [WIDTH-1:0] entry_data                  [0:DEPTH-1];
  reg              running;
  reg  [PTR_W-1:0] wr_ptr;
  reg  [PTR_W-1:0] rd_ptr;

  wire             push = wr_valid && wr_ready;
  wire             pop = rd_valid && rd_ready;

  assign wr_ready = running && (count != COUNT_FULL);
  assign rd_valid = (count != {CNT_W{1'b0}});
  assign rd_data  = entry_data[rd_ptr];

  // Not ready while in reset, so nothing is accepted into a slot that reset
  // is clearing. Writes start one cycle after reset is released.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  // Pointers and count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= {PTR_W{1'b0}};
      rd_ptr <= {PTR_W{1'b0}};
      count  <= {CNT_W{1'b0}};
    end else begin
      if (push) begin
        wr_ptr <= (wr_ptr == PTR_LAST) ? {PTR_W{1'b0}} : wr_ptr + PTR_ONE;
      end
      if (pop) begin
        rd_ptr <= (rd_ptr == PTR_LAST) ? {PTR_W{1'b0}} : rd_ptr + PTR_ONE;
      end
      if (push && !pop) begin
        count <= count + COUNT_ONE;
      end else if (pop && !push) begin
        count <= count - COUNT_ONE;
      end
    end
  end

  // Storage, a register per entry so that synthesis never takes it for a RAM
  genvar entry;
  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_entry
      localparam [PTR_W-1:0] INDEX = entry;
      reg [WIDTH-1:0] data;

      always @(posedge clk) begin
        if (push && (wr_ptr == INDEX)) begin
          data <= wr_data;
        end
      end

      assign entry_data[entry] = data;
    end
  endgenerate

endmodule
