// One Bloom replica: a 64-Kbit partition and the bit at the looked-up index
module mw_anc_probe (
    clk,
    rd_en,
    index,
    hit,
    wr_en,
    wr_word,
    wr_data
);
  localparam integer INDEX_W = 16;
  localparam integer WORD_W = 7;
  localparam integer BIT_W = 9;

  input wire clk;
  input wire rd_en;
  input wire [INDEX_W-1:0] index;
  output wire hit;
  input wire wr_en;
  input wire [WORD_W-1:0] wr_word;
  input wire [511:0] wr_data;

  wire [511:0] word;
  reg [BIT_W-1:0] offset;

  mw_ram_1r1w #(
      .WIDTH (512),
      .DEPTH (128),
      .ADDR_W(WORD_W)
  ) u_part (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(index[INDEX_W-1:BIT_W]),
      .rd_data(word),
      .wr_en  (wr_en),
      .wr_addr(wr_word),
      .wr_data(wr_data)
  );

  always @(posedge clk) begin
    if (rd_en) begin
      offset <= index[BIT_W-1:0];
    end
  end

  assign hit = word[offset];

endmodule
