// Lines of rtl/rul/mw_rul.v around mutant row 22 (the staged-lines-taken register) and of their
// only reader, the stage_busy flags of rtl/flw/mw_flw_miss.v. The FILL decode and the staging
// requests of mw_flw are inputs, shared by both sides of the miter.
module frag_gold (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        fill_write,
    input  wire [ 5:0] fill_count,
    input  wire [ 7:0] s2_tag,
    input  wire        fill_sent,
    input  wire [ 5:0] fill_sent_handler,
    input  wire        fill_has_set,
    output reg         stage_done_valid,
    output reg  [63:0] stage_busy
);

  localparam integer CX_SET_CNT_W = 6;
  localparam integer H = 64;
  localparam integer H_W = 6;

  reg [5:0] stage_done_handler;

  // mw_rul
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_done_valid   <= 1'b0;
      stage_done_handler <= 6'd0;
    end else begin
      stage_done_valid   <= fill_write && (fill_count != {CX_SET_CNT_W{1'b0}});
      stage_done_handler <= s2_tag[5:0];
    end
  end

  // mw_flw_miss
  integer i9;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_busy <= {H{1'b0}};
    end else begin
      for (i9 = 0; i9 < H; i9 = i9 + 1) begin
        if (fill_sent && fill_sent_handler == i9[H_W-1:0] && fill_has_set) begin
          stage_busy[i9] <= 1'b1;
        end else if (stage_done_valid && stage_done_handler == i9[5:0]) begin
          stage_busy[i9] <= 1'b0;
        end
      end
    end
  end

endmodule
