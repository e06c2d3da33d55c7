// Proof harness of mw_fifo and mw_fifo_ram: nothing lost, duplicated or reordered
module mw_fifo_props #(
    parameter integer USE_RAM = 0,
    parameter integer DEPTH   = 4,
    parameter integer ADDR_W  = 2,
    parameter integer CNT_W   = 3,
    parameter integer WIDTH   = 4
) (
    input wire clk,
    input wire rst_n,
    input wire wr_valid,
    input wire [WIDTH-1:0] wr_data,
    input wire rd_ready,
    input wire pick
);

  wire wr_ready;
  wire rd_valid;
  wire [WIDTH-1:0] rd_data;
  wire [CNT_W-1:0] count;

  generate
    if (USE_RAM != 0) begin : g_ram
      mw_fifo_ram #(
          .WIDTH (WIDTH),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W),
          .CNT_W (CNT_W)
      ) dut (
          .clk     (clk),
          .rst_n   (rst_n),
          .wr_valid(wr_valid),
          .wr_ready(wr_ready),
          .wr_data (wr_data),
          .rd_valid(rd_valid),
          .rd_ready(rd_ready),
          .rd_data (rd_data),
          .count   (count)
      );
    end else begin : g_flop
      mw_fifo #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH),
          .CNT_W(CNT_W)
      ) dut (
          .clk     (clk),
          .rst_n   (rst_n),
          .wr_valid(wr_valid),
          .wr_ready(wr_ready),
          .wr_data (wr_data),
          .rd_valid(rd_valid),
          .rd_ready(rd_ready),
          .rd_data (rd_data),
          .count   (count)
      );
    end
  endgenerate

  // Reset in the first cycle, and again at any time later
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @* if (!started) assume (!rst_n);

  wire push = wr_valid && wr_ready;
  wire pop = rd_valid && rd_ready;

  // Own count, and one entry picked at random and followed to the head
  reg [CNT_W:0] fill;
  reg tracking;
  reg [WIDTH-1:0] tracked;
  reg [CNT_W:0] ahead;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill <= 0;
      tracking <= 1'b0;
      ahead <= 0;
    end else begin
      fill <= fill + push - pop;
      if (tracking) begin
        if (pop) begin
          if (ahead == 0) tracking <= 1'b0;
          else ahead <= ahead - 1'b1;
        end
      end else if (push && pick) begin
        tracking <= 1'b1;
        tracked <= wr_data;
        ahead <= fill - pop;
      end
    end
  end

  always @* begin
    if (started && rst_n) begin
      assert (fill <= DEPTH);
      assert ({1'b0, count} == fill);
      assert (rd_valid == (fill != 0));
      if (fill == DEPTH) assert (!wr_ready);
      if (tracking) assert (ahead < fill);
      if (tracking && ahead == 0) assert (rd_data == tracked);
    end
  end

endmodule
