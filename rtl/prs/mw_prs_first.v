// First-beat decode: VLAN tags, L3 offset, IP length and cells to reserve
//
// Everything the reservation and the frame status need is in the first 64 bytes,
// so we decode it from the first beat while the rest of the frame streams in. A
// cut tag and a third tag are parse errors.
// The IP end (L3 offset plus the IP length) is valid once the IPv4 or IPv6 fixed
// header is present and carries the right version.
module mw_prs_first (
    data,
    bytes,
    last,
    eth_kind,
    l3_sel,
    ip_valid,
    ip_end,
    cells
);

  `include "mw_stream.vh"

  localparam integer IP_END_W = 17;
  localparam [1:0] ETH_ERR = 2'd0;
  localparam [1:0] ETH_NONIP = 2'd1;
  localparam [1:0] ETH_IPV4 = 2'd2;
  localparam [1:0] ETH_IPV6 = 2'd3;
  localparam [15:0] TPID_VLAN = 16'h8100;
  localparam [15:0] TPID_QINQ = 16'h88A8;
  localparam [15:0] ETHERTYPE_IPV4 = 16'h0800;
  localparam [15:0] ETHERTYPE_IPV6 = 16'h86DD;
  localparam [CELLS_W-1:0] CELLS_MAX = 6'd36;
  localparam [CELLS_W-1:0] CELLS_ONE = 6'd1;

  // Only bytes 12 to 27 are decoded here
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [511:0] data;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [6:0] bytes;
  input wire last;
  output reg [1:0] eth_kind;
  output reg [1:0] l3_sel;
  output reg ip_valid;
  output reg [IP_END_W-1:0] ip_end;
  output reg [CELLS_W-1:0] cells;

  // Bytes present in this beat
  wire [6:0] beat_length = last ? bytes : 7'd64;

  // Ethernet type after zero, one or two tags
  wire [15:0] type_12 = {data[12*8+:8], data[13*8+:8]};
  wire [15:0] type_16 = {data[16*8+:8], data[17*8+:8]};
  wire [15:0] type_20 = {data[20*8+:8], data[21*8+:8]};
  wire tag_first = (type_12 == TPID_VLAN) || (type_12 == TPID_QINQ);
  wire tag_second = tag_first && ((type_16 == TPID_VLAN) || (type_16 == TPID_QINQ));
  wire tag_third = tag_second && ((type_20 == TPID_VLAN) || (type_20 == TPID_QINQ));
  wire [15:0] ethertype = tag_second ? type_20 : (tag_first ? type_16 : type_12);

  // Fixed IP header fields at the L3 offset
  // Type of service and the low version bits are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  reg [47:0] ip_head;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [6:0] l3_offset;

  // Constant parts of the IP end and of its cell ceiling, one adder each below
  reg [8:0] ipv4_base;
  reg [8:0] ipv6_base;
  reg [8:0] ipv4_round_base;
  reg [8:0] ipv6_round_base;

  always @* begin
    if (tag_second) begin
      ip_head   = data[22*8+:48];
      l3_offset = 7'd22;
    end else if (tag_first) begin
      ip_head   = data[18*8+:48];
      l3_offset = 7'd18;
    end else begin
      ip_head   = data[14*8+:48];
      l3_offset = 7'd14;
    end
    ipv4_base = {2'd0, l3_offset};
    ipv6_base = {2'd0, l3_offset} + 9'd40;
    ipv4_round_base = {2'd0, l3_offset} + 9'd255;
    ipv6_round_base = {2'd0, l3_offset} + 9'd295;
  end

  wire [3:0] ip_version = ip_head[7:4];
  wire [15:0] ipv4_total = {ip_head[2*8+:8], ip_head[3*8+:8]};
  wire [15:0] ipv6_payload = {ip_head[4*8+:8], ip_head[5*8+:8]};
  wire ipv4_present = ({1'b0, beat_length} >= {1'b0, l3_offset} + 8'd20);
  wire ipv6_present = ({1'b0, beat_length} >= {1'b0, l3_offset} + 8'd40);
  wire [IP_END_W-1:0] ipv4_end = {1'b0, ipv4_total} + {8'd0, ipv4_base};
  wire [IP_END_W-1:0] ipv6_end = {1'b0, ipv6_payload} + {8'd0, ipv6_base};

  // Ceiling of the IP end over 256-byte cells
  // Bits 7:0 are the byte within the last cell
  /* verilator lint_off UNUSEDSIGNAL */
  wire [IP_END_W-1:0] ipv4_round = {1'b0, ipv4_total} + {8'd0, ipv4_round_base};
  wire [IP_END_W-1:0] ipv6_round = {1'b0, ipv6_payload} + {8'd0, ipv6_round_base};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [8:0] cell_count = (ethertype == ETHERTYPE_IPV4) ? ipv4_round[IP_END_W-1:8] :
      ipv6_round[IP_END_W-1:8];

  always @* begin
    eth_kind = ETH_NONIP;
    l3_sel   = tag_second ? 2'd2 : (tag_first ? 2'd1 : 2'd0);
    ip_valid = 1'b0;
    ip_end   = {IP_END_W{1'b0}};
    if ((beat_length < 7'd14) || (tag_first && (beat_length < 7'd18)) ||
        (tag_second && (beat_length < 7'd22)) || tag_third) begin
      eth_kind = ETH_ERR;
    end else if (ethertype == ETHERTYPE_IPV4) begin
      eth_kind = ETH_IPV4;
      ip_valid = ipv4_present && (ip_version == 4'd4);
      ip_end   = ipv4_end;
    end else if (ethertype == ETHERTYPE_IPV6) begin
      eth_kind = ETH_IPV6;
      ip_valid = ipv6_present && (ip_version == 4'd6);
      ip_end   = ipv6_end;
    end
  end

  // A frame that ends in its first beat fits one cell
  always @* begin
    if (last) begin
      cells = CELLS_ONE;
    end else if (!ip_valid || (cell_count > {3'd0, CELLS_MAX})) begin
      cells = CELLS_MAX;
    end else begin
      cells = cell_count[CELLS_W-1:0];
    end
  end

endmodule
