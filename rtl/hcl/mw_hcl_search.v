// Pipelined boundary search of one field in one rule group
//
// We find the elementary interval of a value, which is the number of boundaries at or below
// it, by a binary search over an implicit tree of the 512 boundaries. Level k (0 to 8) holds
// boundaries i whose low 9 - k bits are a zero followed by ones, so node j of level k is
// boundary (2j + 1) * 2^(8 - k) - 1, and level 9 holds boundary 511 alone. Each level is its
// own RAM and takes two stages, a read and a compare.
module mw_hcl_search #(
    parameter integer VALUE_W = 128
) (
    input wire clk,

    // Valid and bank at each level's read stage
    input wire [           9:0] read_valid,
    input wire [           9:0] read_bank,
    input wire [VALUE_W*10-1:0] compare_value,

    // Boundary writes
    input wire               wr_en,
    input wire               wr_bank,
    input wire [        8:0] wr_index,
    input wire [VALUE_W-1:0] wr_value,

    // Interval index at stage 20
    output reg [9:0] interval_s20
);

  localparam integer LEVELS = 10;
  localparam integer POS_W = 9;
  localparam [POS_W-1:0] POS_LAST = 9'h1FF;

  // Position at each level's read stage, level 0 starting at the root
  reg [POS_W-1:0] pos_read   [1:LEVELS-1];
  reg [POS_W-1:0] pos_compare[0:LEVELS-1];

  genvar k;

  generate
    for (k = 0; k < LEVELS; k = k + 1) begin : g_level
      localparam integer NODE_W = (k < 9) ? k : 0;
      localparam integer ADDR_W = NODE_W + 1;
      localparam integer DEPTH = 2 << NODE_W;
      localparam integer MASK_VALUE = (k < 9) ? ((2 << (8 - k)) - 1) : 511;
      localparam integer PATTERN_VALUE = (k < 9) ? ((1 << (8 - k)) - 1) : 511;
      localparam integer STEP_VALUE = (k < 9) ? (1 << (8 - k)) : 0;
      localparam [POS_W-1:0] INDEX_MASK = MASK_VALUE[POS_W-1:0];
      localparam [POS_W-1:0] INDEX_PATTERN = PATTERN_VALUE[POS_W-1:0];
      localparam [POS_W-1:0] STEP = STEP_VALUE[POS_W-1:0];

      wire [ ADDR_W-1:0] rd_addr;
      wire [ ADDR_W-1:0] wr_addr;
      wire [VALUE_W-1:0] boundary;
      wire [VALUE_W-1:0] value = compare_value[k*VALUE_W+:VALUE_W];
      wire               level_wr_en = wr_en && ((wr_index & INDEX_MASK) == INDEX_PATTERN);
      wire               at_or_below = (boundary <= value);

      wire [  POS_W-1:0] pos_level;

      if (k == 0) begin : g_root
        assign pos_level = {POS_W{1'b0}};
      end else begin : g_below
        assign pos_level = pos_read[k];
      end

      if (k == 0 || k == 9) begin : g_single
        assign rd_addr = read_bank[k];
        assign wr_addr = wr_bank;
      end else begin : g_tree
        assign rd_addr = {read_bank[k], pos_level[8-:NODE_W]};
        assign wr_addr = {wr_bank, wr_index[8-:NODE_W]};
      end

      mw_ram_1r1w #(
          .WIDTH (VALUE_W),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W)
      ) u_bound (
          .clk    (clk),
          .rd_en  (read_valid[k]),
          .rd_addr(rd_addr),
          .rd_data(boundary),
          .wr_en  (level_wr_en),
          .wr_addr(wr_addr),
          .wr_data(wr_value)
      );

      // Position travels with the read
      always @(posedge clk) begin
        pos_compare[k] <= pos_level;
      end

      // Compare and step
      if (k < 9) begin : g_step
        always @(posedge clk) begin
          pos_read[k+1] <= at_or_below ? (pos_compare[k] | STEP) : pos_compare[k];
        end
      end else begin : g_last
        always @(posedge clk) begin
          interval_s20 <= (at_or_below && pos_compare[k] == POS_LAST) ? 10'd512 :
              {1'b0, pos_compare[k]};
        end
      end
    end
  endgenerate

endmodule
