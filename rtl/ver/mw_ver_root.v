// Anchor lookup: CRC-32C of the folded anchor and the class's index memory
module mw_ver_root #(
    parameter integer POS_W   = 13,
    parameter integer SEQ_W   = 4,
    parameter integer NODE_W  = 16,
    parameter integer INDEX_W = 33,
    parameter integer IDX_W   = 15
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  issue_valid,
    input  wire [           5:0] issue_idx,
    input  wire [     POS_W-1:0] issue_ring,
    input  wire [           1:0] issue_class,
    input  wire [     SEQ_W-1:0] issue_seq,
    input  wire [(1<<SEQ_W)-1:0] pkt_epoch,
    output wire                  ring_rd_en,
    output wire [     POS_W-1:0] ring_rd_pos,
    input  wire [         263:0] ring_window,
    input  wire                  index_wr_en,
    input  wire [           1:0] index_wr_class,
    input  wire                  index_wr_bank,
    input  wire [     IDX_W-1:0] index_wr_addr,
    input  wire [   INDEX_W-1:0] index_wr_data,
    output wire                  res_valid,
    output wire [           5:0] res_idx,
    output wire                  res_hit,
    output wire [    NODE_W-1:0] res_node
);

  `include "mw_tbl.vh"

  localparam [31:0] POLY_CRC32C = 32'h1EDC6F41;
  localparam integer CLASSES = 3;

  assign ring_rd_en  = issue_valid;
  assign ring_rd_pos = issue_ring;

  // Stage 1, ring read in flight
  reg       s1_valid;
  reg [5:0] s1_idx;
  reg [1:0] s1_class;
  reg       s1_bank;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= issue_valid;
    end
  end

  always @(posedge clk) begin
    s1_idx   <= issue_idx;
    s1_class <= issue_class;
    s1_bank  <= pkt_epoch[issue_seq];
  end

  // Folded anchor, first byte in the top bits
  reg [127:0] anchor;
  integer b;
  always @* begin
    for (b = 0; b < 16; b = b + 1) begin
      anchor[127-8*b-:8] = fold(ring_window[8*b+:8]);
    end
  end

  // Stage 2
  reg         s2_valid;
  reg [  5:0] s2_idx;
  reg [  1:0] s2_class;
  reg         s2_bank;
  reg [127:0] s2_anchor;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always @(posedge clk) begin
    s2_idx    <= s1_idx;
    s2_class  <= s1_class;
    s2_bank   <= s1_bank;
    s2_anchor <= anchor;
  end

  wire [31:0] crc4;
  wire [31:0] crc8;
  wire [31:0] crc16;

  mw_crc #(
      .DATA_W(32),
      .POLY  (POLY_CRC32C)
  ) u_crc4 (
      .data_in(s2_anchor[127:96]),
      .crc_out(crc4)
  );

  mw_crc #(
      .DATA_W(64),
      .POLY  (POLY_CRC32C)
  ) u_crc8 (
      .data_in(s2_anchor[127:64]),
      .crc_out(crc8)
  );

  mw_crc #(
      .DATA_W(128),
      .POLY  (POLY_CRC32C)
  ) u_crc16 (
      .data_in(s2_anchor),
      .crc_out(crc16)
  );

  // Stage 3
  reg        s3_valid;
  reg [ 5:0] s3_idx;
  reg [ 1:0] s3_class;
  reg        s3_bank;
  reg [31:0] s3_crc;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
    end
  end

  always @(posedge clk) begin
    s3_idx   <= s2_idx;
    s3_class <= s2_class;
    s3_bank  <= s2_bank;
    s3_crc   <= (s2_class == 2'd0) ? crc4 : ((s2_class == 2'd1) ? crc8 : crc16);
  end

  // Index memories, one per class, bank in the top address bit
  wire [VX_W-1:0] index_data[0:CLASSES-1];

  genvar c;
  generate
    for (c = 0; c < CLASSES; c = c + 1) begin : g_index
      mw_ram_1r1w #(
          .WIDTH (VX_W),
          .DEPTH (2 << IDX_W),
          .ADDR_W(IDX_W + 1)
      ) u_index (
          .clk    (clk),
          .rd_en  (s3_valid && (s3_class == c)),
          .rd_addr({s3_bank, s3_crc[IDX_W-1:0]}),
          .rd_data(index_data[c]),
          .wr_en  (index_wr_en && (index_wr_class == c)),
          .wr_addr({index_wr_bank, index_wr_addr}),
          .wr_data(index_wr_data)
      );
    end
  endgenerate

  // Stage 4
  reg        s4_valid;
  reg [ 5:0] s4_idx;
  reg [ 1:0] s4_class;
  reg [15:0] s4_check;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid <= 1'b0;
    end else begin
      s4_valid <= s3_valid;
    end
  end

  always @(posedge clk) begin
    s4_idx   <= s3_idx;
    s4_class <= s3_class;
    s4_check <= s3_crc[30:15];
  end

  // The CRC's top bit is in neither the index nor the check
  wire unused_crc_bit = s3_crc[31];

  wire [VX_W-1:0] entry = (s4_class == 2'd0) ? index_data[0] : ((s4_class == 2'd1) ? index_data[1] : index_data[2]);

  assign res_valid = s4_valid;
  assign res_idx = s4_idx;
  assign res_hit   = entry[VX_VALID_LSB] && (entry[VX_CHECK_LSB+:VX_CHECK_W] == s4_check) && (s4_class != 2'd3);
  assign res_node = entry[VX_ROOT_LSB+:NODE_W];

  function automatic [7:0] fold;
    input [7:0] value;
    begin
      fold = ((value >= 8'h41) && (value <= 8'h5A)) ? (value | 8'h20) : value;
    end
  endfunction

endmodule
