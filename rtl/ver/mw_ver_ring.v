// Payload ring of the verifier, three read copies with even and odd line banks.
// Bytes are packed into 32-byte lines at a running byte position. A packet
// is sealed at its end, which writes its last partial line and moves the
// position to the next line, so every packet starts on a line boundary and
// every byte of a sealed packet is in the RAM. Lines k and k+1 of one beat
// always fall in different banks, so a seal can write both in one cycle.
module mw_ver_ring #(
    parameter integer POS_W = 13
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               in_valid,
    input  wire [      255:0] in_bytes,
    input  wire [        5:0] in_count,
    input  wire               in_seal,
    output reg  [  POS_W-1:0] wr_pos,
    input  wire [        2:0] rd_en,
    input  wire [3*POS_W-1:0] rd_pos,
    output wire [  3*264-1:0] rd_window
);

  localparam integer LINE_W = 256;
  localparam integer LINES_LOG2 = 7;
  localparam integer BANK_DEPTH = 64;
  localparam integer BANK_ADDR_W = 6;
  localparam integer COPIES = 3;
  localparam integer WINDOW_W = 264;
  localparam [5:0] LINE_BYTES = 6'd32;
  localparam [POS_W-1:0] ONE_LINE = 32;
  localparam [POS_W-1:0] TWO_LINES = 64;

  reg [LINE_W-1:0] line_buffer;

  wire [4:0] fill = wr_pos[4:0];
  wire [LINES_LOG2-1:0] line_index = wr_pos[11:5];
  wire [LINES_LOG2-1:0] line_next = line_index + 1'b1;
  wire [5:0] line_sum = {1'b0, fill} + in_count;
  wire line_complete = (line_sum >= LINE_BYTES);
  wire [5:0] spill_count = line_sum - LINE_BYTES;

  // Beat rotated to its place in the line
  wire [  LINE_W-1:0] rotated = (in_bytes << {fill, 3'b000}) | (in_bytes >> (9'd256 - {1'b0, fill, 3'b000}));

  reg [LINE_W-1:0] merged;
  integer j;
  always @* begin
    for (j = 0; j < 32; j = j + 1) begin
      merged[8*j+:8] = (j < fill) ? line_buffer[8*j+:8] : rotated[8*j+:8];
    end
  end

  // Line writes
  wire write_line = in_valid && (line_complete || (in_seal && (line_sum != 6'd0)));
  wire write_spill = in_valid && in_seal && line_complete && (spill_count != 6'd0);

  wire even_write = (write_line && !line_index[0]) || (write_spill && !line_next[0]);
  wire odd_write = (write_line && line_index[0]) || (write_spill && line_next[0]);
  wire [BANK_ADDR_W-1:0] even_write_addr = line_index[0] ? line_next[LINES_LOG2-1:1] : line_index[LINES_LOG2-1:1];
  wire [BANK_ADDR_W-1:0] odd_write_addr = line_index[0] ? line_index[LINES_LOG2-1:1] : line_next[LINES_LOG2-1:1];
  wire [LINE_W-1:0] even_write_data = line_index[0] ? rotated : merged;
  wire [LINE_W-1:0] odd_write_data = line_index[0] ? merged : rotated;

  // Write position
  wire [POS_W-1:0] line_base = {wr_pos[POS_W-1:5], 5'd0};
  reg [POS_W-1:0] position_next;
  always @* begin
    position_next = wr_pos;
    if (in_valid) begin
      if (!in_seal) begin
        position_next = wr_pos + {{(POS_W - 6) {1'b0}}, in_count};
      end else if (line_complete && (spill_count != 6'd0)) begin
        position_next = line_base + TWO_LINES;
      end else if (line_complete || (line_sum != 6'd0)) begin
        position_next = line_base + ONE_LINE;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_pos <= {POS_W{1'b0}};
    end else begin
      wr_pos <= position_next;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      line_buffer <= line_complete ? rotated : merged;
    end
  end

  // Read copies
  genvar g;
  generate
    for (g = 0; g < COPIES; g = g + 1) begin : g_copy
      wire [POS_W-1:0] read_pos = rd_pos[POS_W*g+:POS_W];
      wire [LINES_LOG2-1:0] read_line = read_pos[11:5];
      wire [LINES_LOG2-1:0] read_next = read_line + 1'b1;
      wire [BANK_ADDR_W-1:0] even_read_addr = read_line[0] ? read_next[LINES_LOG2-1:1] : read_line[LINES_LOG2-1:1];
      wire [BANK_ADDR_W-1:0] odd_read_addr = read_line[0] ? read_line[LINES_LOG2-1:1] : read_next[LINES_LOG2-1:1];
      wire [LINE_W-1:0] even_data;
      wire [LINE_W-1:0] odd_data;
      reg [4:0] read_offset;
      reg read_odd;

      mw_ram_1r1w #(
          .WIDTH (LINE_W),
          .DEPTH (BANK_DEPTH),
          .ADDR_W(BANK_ADDR_W)
      ) u_even (
          .clk    (clk),
          .rd_en  (rd_en[g]),
          .rd_addr(even_read_addr),
          .rd_data(even_data),
          .wr_en  (even_write),
          .wr_addr(even_write_addr),
          .wr_data(even_write_data)
      );

      mw_ram_1r1w #(
          .WIDTH (LINE_W),
          .DEPTH (BANK_DEPTH),
          .ADDR_W(BANK_ADDR_W)
      ) u_odd (
          .clk    (clk),
          .rd_en  (rd_en[g]),
          .rd_addr(odd_read_addr),
          .rd_data(odd_data),
          .wr_en  (odd_write),
          .wr_addr(odd_write_addr),
          .wr_data(odd_write_data)
      );

      always @(posedge clk) begin
        if (rd_en[g]) begin
          read_offset <= read_pos[4:0];
          read_odd    <= read_line[0];
        end
      end

      wire [2*LINE_W-1:0] pair = read_odd ? {even_data, odd_data} : {odd_data, even_data};
      wire [2*LINE_W-1:0] shifted = pair >> {read_offset, 3'b000};
      wire unused_read_bits = ^{read_pos[POS_W-1:12], read_next[0], shifted[2*LINE_W-1:WINDOW_W]};
      assign rd_window[WINDOW_W*g+:WINDOW_W] = shifted[WINDOW_W-1:0];
    end
  endgenerate

endmodule
