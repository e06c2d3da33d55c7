// One IPv6 extension header step of the parse pipeline
//
// Hop-by-hop, routing and destination options headers are skipped one per
// pipeline stage. The header must fit in the first 256 bytes, in the frame and
// in the IP length, first for its two fixed bytes and then for its full length.
module mw_prs_ext (
    header,
    in_done,
    in_pstat,
    in_ipv6,
    in_proto,
    in_offset,
    in_length,
    in_ip_end,
    out_done,
    out_pstat,
    out_proto,
    out_offset
);

  `include "mw_stream.vh"

  localparam integer HEADER_W = 2048;
  localparam integer OFFSET_W = 12;
  localparam integer LENGTH_W = 9;
  localparam integer IP_END_W = 17;
  localparam [7:0] PROTO_HOP_BY_HOP = 8'd0;
  localparam [7:0] PROTO_ROUTING = 8'd43;
  localparam [7:0] PROTO_DEST_OPTIONS = 8'd60;
  localparam [OFFSET_W-1:0] HEADER_LIMIT = 12'd256;

  input wire [HEADER_W-1:0] header;
  input wire in_done;
  input wire [ST_PSTAT_W-1:0] in_pstat;
  input wire in_ipv6;
  input wire [7:0] in_proto;
  input wire [OFFSET_W-1:0] in_offset;
  input wire [LENGTH_W-1:0] in_length;
  input wire [IP_END_W-1:0] in_ip_end;
  output reg out_done;
  output reg [ST_PSTAT_W-1:0] out_pstat;
  output reg [7:0] out_proto;
  output reg [OFFSET_W-1:0] out_offset;

  wire is_extension = (in_proto == PROTO_HOP_BY_HOP) || (in_proto == PROTO_ROUTING) ||
      (in_proto == PROTO_DEST_OPTIONS);
  wire active = !in_done && in_ipv6 && is_extension;

  // Next header and length in 8-byte units, at an even offset
  wire [6:0] word_index = in_offset[7:1];
  wire [15:0] word = header[word_index*16+:16];
  wire [7:0] next_header = word[7:0];
  wire [7:0] length_units = word[15:8];

  // Room from the offset to the window end, the frame end and the IP end, worked
  // out from registers while the word is read, so that only a compare follows the
  // word select. While the packet is parsed the offset is within all three.
  wire [OFFSET_W-1:0] room_window = HEADER_LIMIT - in_offset;
  wire [OFFSET_W-1:0] room_frame = {3'd0, in_length} - in_offset;
  wire [IP_END_W-1:0] room_ip = in_ip_end - {5'd0, in_offset};

  // The two fixed bytes
  wire fixed_long = (room_window < 12'd2);
  wire fixed_cut = (room_frame < 12'd2) || (room_ip < 17'd2);

  // The whole header of (units + 1) x 8 bytes
  wire [OFFSET_W-1:0] units_bytes = {1'b0, length_units, 3'b000};
  wire header_long = (room_window < 12'd8) || (units_bytes > room_window - 12'd8);
  wire header_cut = (room_frame < 12'd8) || (units_bytes > room_frame - 12'd8) ||
      (room_ip < 17'd8) || ({5'd0, units_bytes} > room_ip - 17'd8);
  wire [OFFSET_W-1:0] header_end = in_offset + units_bytes + 12'd8;

  always @* begin
    out_done   = in_done;
    out_pstat  = in_pstat;
    out_proto  = in_proto;
    out_offset = in_offset;
    if (active) begin
      if (fixed_long || (!fixed_cut && header_long)) begin
        out_done  = 1'b1;
        out_pstat = PSTAT_HDR_LONG;
      end else if (fixed_cut || header_cut) begin
        out_done  = 1'b1;
        out_pstat = PSTAT_PARSE_ERR;
      end else begin
        out_proto  = next_header;
        out_offset = header_end;
      end
    end
  end

endmodule
