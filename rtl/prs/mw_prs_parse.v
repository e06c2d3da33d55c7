// Header parse pipeline: IP header, three IPv6 extension headers, TCP or UDP, hashes
//
// The first 256 bytes of a frame enter as one word with the first-beat decode.
// Each stage settles one header and sets done with the parse status once the
// outcome is known, after which later stages pass the packet on unchanged. The
// pipeline never stalls, so the caller keeps room downstream for every packet
// in it. A packet leaves six cycles after it enters.
module mw_prs_parse (
    clk,
    rst_n,
    in_valid,
    in_header,
    in_length,
    in_eth_kind,
    in_l3_sel,
    in_ip_valid,
    in_ip_end,
    in_meta,
    out_valid,
    out_pstat,
    out_flowpkt,
    out_key,
    out_hash1,
    out_hash2,
    out_pay_off,
    out_pay_len,
    out_tcp_seq,
    out_tcp_flags,
    out_meta
);

  parameter integer META_W = 44;

  `include "mw_stream.vh"

  localparam integer HEADER_W = 2048;
  localparam integer OFFSET_W = 12;
  localparam integer LENGTH_W = 9;
  localparam integer IP_END_W = 17;
  localparam integer ADDR_W = 128;
  localparam integer L4_W = 112;
  localparam [1:0] ETH_ERR = 2'd0;
  localparam [1:0] ETH_NONIP = 2'd1;
  localparam [1:0] ETH_IPV4 = 2'd2;
  localparam [7:0] PROTO_HOP_BY_HOP = 8'd0;
  localparam [7:0] PROTO_TCP = 8'd6;
  localparam [7:0] PROTO_UDP = 8'd17;
  localparam [7:0] PROTO_ROUTING = 8'd43;
  localparam [7:0] PROTO_FRAGMENT = 8'd44;
  localparam [7:0] PROTO_DEST_OPTIONS = 8'd60;
  localparam [OFFSET_W-1:0] HEADER_LIMIT = 12'd256;
  localparam [ADDR_W-1:0] IPV4_MAPPED = {80'd0, 16'hFFFF, 32'd0};
  localparam integer HASH_IN_W = 304;

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire [HEADER_W-1:0] in_header;
  input wire [LENGTH_W-1:0] in_length;
  input wire [1:0] in_eth_kind;
  input wire [1:0] in_l3_sel;
  input wire in_ip_valid;
  input wire [IP_END_W-1:0] in_ip_end;
  input wire [META_W-1:0] in_meta;
  output wire out_valid;
  output wire [ST_PSTAT_W-1:0] out_pstat;
  output wire out_flowpkt;
  output wire [KEY_W-1:0] out_key;
  output wire [HASH_W-1:0] out_hash1;
  output wire [HASH_W-1:0] out_hash2;
  output wire [ST_PAY_OFF_W-1:0] out_pay_off;
  output wire [ST_PAY_LEN_W-1:0] out_pay_len;
  output wire [SEQ_W-1:0] out_tcp_seq;
  output wire [7:0] out_tcp_flags;
  output wire [META_W-1:0] out_meta;

  // Header end against the window, the frame and the IP length
  function [ST_PSTAT_W-1:0] fit_status;
    input [OFFSET_W-1:0] end_byte;
    input [LENGTH_W-1:0] length;
    input [IP_END_W-1:0] ip_end;
    begin
      if (end_byte > HEADER_LIMIT) begin
        fit_status = PSTAT_HDR_LONG;
      end else if (end_byte > {3'd0, length}) begin
        fit_status = PSTAT_PARSE_ERR;
      end else if ({5'd0, end_byte} > ip_end) begin
        fit_status = PSTAT_PARSE_ERR;
      end else begin
        fit_status = PSTAT_OK;
      end
    end
  endfunction

  // Network-order bytes to a number, first byte most significant
  function [ADDR_W-1:0] address_of;
    input [ADDR_W-1:0] wire_bytes;
    integer i;
    begin
      for (i = 0; i < 16; i = i + 1) begin
        address_of[(15-i)*8+:8] = wire_bytes[i*8+:8];
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stage 1: IP header
  // ---------------------------------------------------------------------------

  // The window holds IPv4 and IPv6 layouts, and neither uses every byte
  /* verilator lint_off UNUSEDSIGNAL */
  reg [319:0] ip_window;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [OFFSET_W-1:0] l3_offset;

  always @* begin
    case (in_l3_sel)
      2'd1: begin
        ip_window = in_header[18*8+:320];
        l3_offset = 12'd18;
      end
      2'd2: begin
        ip_window = in_header[22*8+:320];
        l3_offset = 12'd22;
      end
      default: begin
        ip_window = in_header[14*8+:320];
        l3_offset = 12'd14;
      end
    endcase
  end

  wire [OFFSET_W-1:0] ipv4_header_bytes = {6'd0, ip_window[3:0], 2'b00};
  wire [15:0] ipv4_total = {ip_window[2*8+:8], ip_window[3*8+:8]};
  wire [13:0] ipv4_fragment = {ip_window[6*8+:6], ip_window[7*8+:8]};
  wire [OFFSET_W-1:0] ipv4_end = l3_offset + ipv4_header_bytes;
  wire [ADDR_W-1:0] ipv4_src = IPV4_MAPPED | {96'd0, ip_window[12*8+:8], ip_window[13*8+:8],
      ip_window[14*8+:8], ip_window[15*8+:8]};
  wire [ADDR_W-1:0] ipv4_dst = IPV4_MAPPED | {96'd0, ip_window[16*8+:8], ip_window[17*8+:8],
      ip_window[18*8+:8], ip_window[19*8+:8]};
  wire [ADDR_W-1:0] ipv6_src = address_of(ip_window[8*8+:128]);
  wire [ADDR_W-1:0] ipv6_dst = address_of(ip_window[24*8+:128]);

  reg ip_done;
  reg [ST_PSTAT_W-1:0] ip_pstat;
  reg ip_ipv6;
  reg [7:0] ip_proto;
  reg [ADDR_W-1:0] ip_src;
  reg [ADDR_W-1:0] ip_dst;
  reg [OFFSET_W-1:0] ip_offset;
  reg ip_fragment;

  always @* begin
    ip_done     = 1'b0;
    ip_pstat    = PSTAT_OK;
    ip_ipv6     = 1'b0;
    ip_proto    = 8'd0;
    ip_src      = {ADDR_W{1'b0}};
    ip_dst      = {ADDR_W{1'b0}};
    ip_offset   = l3_offset;
    ip_fragment = 1'b0;
    if (in_eth_kind == ETH_ERR) begin
      ip_done  = 1'b1;
      ip_pstat = PSTAT_PARSE_ERR;
    end else if (in_eth_kind == ETH_NONIP) begin
      ip_done  = 1'b1;
      ip_pstat = PSTAT_NONFLOW;
    end else if (!in_ip_valid) begin
      ip_done  = 1'b1;
      ip_pstat = PSTAT_PARSE_ERR;
    end else if (in_eth_kind == ETH_IPV4) begin
      ip_proto    = ip_window[9*8+:8];
      ip_src      = ipv4_src;
      ip_dst      = ipv4_dst;
      ip_offset   = ipv4_end;
      ip_fragment = (ipv4_fragment != 14'd0);
      if ((ipv4_header_bytes < 12'd20) || (ipv4_total < {4'd0, ipv4_header_bytes}) ||
          (ipv4_end > {3'd0, in_length})) begin
        ip_done  = 1'b1;
        ip_pstat = PSTAT_PARSE_ERR;
      end
    end else begin
      ip_ipv6   = 1'b1;
      ip_proto  = ip_window[6*8+:8];
      ip_src    = ipv6_src;
      ip_dst    = ipv6_dst;
      ip_offset = l3_offset + 12'd40;
    end
  end

  // Stage 1 registers
  reg valid_p1;
  reg [HEADER_W-1:0] header_p1;
  reg [LENGTH_W-1:0] length_p1;
  reg [IP_END_W-1:0] ip_end_p1;
  reg [META_W-1:0] meta_p1;
  reg done_p1;
  reg [ST_PSTAT_W-1:0] pstat_p1;
  reg ipv6_p1;
  reg [7:0] proto_p1;
  reg [ADDR_W-1:0] src_p1;
  reg [ADDR_W-1:0] dst_p1;
  reg [OFFSET_W-1:0] offset_p1;
  reg fragment_p1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p1 <= 1'b0;
    end else begin
      valid_p1 <= in_valid;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      header_p1   <= in_header;
      length_p1   <= in_length;
      ip_end_p1   <= in_ip_end;
      meta_p1     <= in_meta;
      done_p1     <= ip_done;
      pstat_p1    <= ip_pstat;
      ipv6_p1     <= ip_ipv6;
      proto_p1    <= ip_proto;
      src_p1      <= ip_src;
      dst_p1      <= ip_dst;
      offset_p1   <= ip_offset;
      fragment_p1 <= ip_fragment;
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 2 to 4: IPv6 extension headers
  // ---------------------------------------------------------------------------

  wire ext1_done;
  wire [ST_PSTAT_W-1:0] ext1_pstat;
  wire [7:0] ext1_proto;
  wire [OFFSET_W-1:0] ext1_offset;

  mw_prs_ext u_ext1 (
      .header    (header_p1),
      .in_done   (done_p1),
      .in_pstat  (pstat_p1),
      .in_ipv6   (ipv6_p1),
      .in_proto  (proto_p1),
      .in_offset (offset_p1),
      .in_length (length_p1),
      .in_ip_end (ip_end_p1),
      .out_done  (ext1_done),
      .out_pstat (ext1_pstat),
      .out_proto (ext1_proto),
      .out_offset(ext1_offset)
  );

  reg valid_p2;
  reg [HEADER_W-1:0] header_p2;
  reg [LENGTH_W-1:0] length_p2;
  reg [IP_END_W-1:0] ip_end_p2;
  reg [META_W-1:0] meta_p2;
  reg done_p2;
  reg [ST_PSTAT_W-1:0] pstat_p2;
  reg ipv6_p2;
  reg [7:0] proto_p2;
  reg [ADDR_W-1:0] src_p2;
  reg [ADDR_W-1:0] dst_p2;
  reg [OFFSET_W-1:0] offset_p2;
  reg fragment_p2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p2 <= 1'b0;
    end else begin
      valid_p2 <= valid_p1;
    end
  end

  always @(posedge clk) begin
    if (valid_p1) begin
      header_p2   <= header_p1;
      length_p2   <= length_p1;
      ip_end_p2   <= ip_end_p1;
      meta_p2     <= meta_p1;
      done_p2     <= ext1_done;
      pstat_p2    <= ext1_pstat;
      ipv6_p2     <= ipv6_p1;
      proto_p2    <= ext1_proto;
      src_p2      <= src_p1;
      dst_p2      <= dst_p1;
      offset_p2   <= ext1_offset;
      fragment_p2 <= fragment_p1;
    end
  end

  wire ext2_done;
  wire [ST_PSTAT_W-1:0] ext2_pstat;
  wire [7:0] ext2_proto;
  wire [OFFSET_W-1:0] ext2_offset;

  mw_prs_ext u_ext2 (
      .header    (header_p2),
      .in_done   (done_p2),
      .in_pstat  (pstat_p2),
      .in_ipv6   (ipv6_p2),
      .in_proto  (proto_p2),
      .in_offset (offset_p2),
      .in_length (length_p2),
      .in_ip_end (ip_end_p2),
      .out_done  (ext2_done),
      .out_pstat (ext2_pstat),
      .out_proto (ext2_proto),
      .out_offset(ext2_offset)
  );

  reg valid_p3;
  reg [HEADER_W-1:0] header_p3;
  reg [LENGTH_W-1:0] length_p3;
  reg [IP_END_W-1:0] ip_end_p3;
  reg [META_W-1:0] meta_p3;
  reg done_p3;
  reg [ST_PSTAT_W-1:0] pstat_p3;
  reg ipv6_p3;
  reg [7:0] proto_p3;
  reg [ADDR_W-1:0] src_p3;
  reg [ADDR_W-1:0] dst_p3;
  reg [OFFSET_W-1:0] offset_p3;
  reg fragment_p3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p3 <= 1'b0;
    end else begin
      valid_p3 <= valid_p2;
    end
  end

  always @(posedge clk) begin
    if (valid_p2) begin
      header_p3   <= header_p2;
      length_p3   <= length_p2;
      ip_end_p3   <= ip_end_p2;
      meta_p3     <= meta_p2;
      done_p3     <= ext2_done;
      pstat_p3    <= ext2_pstat;
      ipv6_p3     <= ipv6_p2;
      proto_p3    <= ext2_proto;
      src_p3      <= src_p2;
      dst_p3      <= dst_p2;
      offset_p3   <= ext2_offset;
      fragment_p3 <= fragment_p2;
    end
  end

  wire ext3_done;
  wire [ST_PSTAT_W-1:0] ext3_pstat;
  wire [7:0] ext3_proto;
  wire [OFFSET_W-1:0] ext3_offset;

  mw_prs_ext u_ext3 (
      .header    (header_p3),
      .in_done   (done_p3),
      .in_pstat  (pstat_p3),
      .in_ipv6   (ipv6_p3),
      .in_proto  (proto_p3),
      .in_offset (offset_p3),
      .in_length (length_p3),
      .in_ip_end (ip_end_p3),
      .out_done  (ext3_done),
      .out_pstat (ext3_pstat),
      .out_proto (ext3_proto),
      .out_offset(ext3_offset)
  );

  reg valid_p4;
  reg [HEADER_W-1:0] header_p4;
  reg [LENGTH_W-1:0] length_p4;
  reg [IP_END_W-1:0] ip_end_p4;
  reg [META_W-1:0] meta_p4;
  reg done_p4;
  reg [ST_PSTAT_W-1:0] pstat_p4;
  reg ipv6_p4;
  reg [7:0] proto_p4;
  reg [ADDR_W-1:0] src_p4;
  reg [ADDR_W-1:0] dst_p4;
  reg [OFFSET_W-1:0] offset_p4;
  reg fragment_p4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p4 <= 1'b0;
    end else begin
      valid_p4 <= valid_p3;
    end
  end

  always @(posedge clk) begin
    if (valid_p3) begin
      header_p4   <= header_p3;
      length_p4   <= length_p3;
      ip_end_p4   <= ip_end_p3;
      meta_p4     <= meta_p3;
      done_p4     <= ext3_done;
      pstat_p4    <= ext3_pstat;
      ipv6_p4     <= ipv6_p3;
      proto_p4    <= ext3_proto;
      src_p4      <= src_p3;
      dst_p4      <= dst_p3;
      offset_p4   <= ext3_offset;
      fragment_p4 <= fragment_p3;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5: end of the extension chain, L4 header bytes
  // ---------------------------------------------------------------------------

  wire still_extension = ipv6_p4 && ((proto_p4 == PROTO_HOP_BY_HOP) ||
      (proto_p4 == PROTO_ROUTING) || (proto_p4 == PROTO_DEST_OPTIONS));
  wire chain_long = !done_p4 && still_extension;

  // Bytes past the window read as zero
  wire [HEADER_W+L4_W-1:0] header_padded = {{L4_W{1'b0}}, header_p4};
  wire [6:0] l4_index = offset_p4[7:1];
  wire [L4_W-1:0] l4_bytes = header_padded[l4_index*16+:L4_W];

  reg valid_p5;
  // The acknowledgement number and reserved bits are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  reg [L4_W-1:0] l4_p5;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [LENGTH_W-1:0] length_p5;
  reg [IP_END_W-1:0] ip_end_p5;
  reg [META_W-1:0] meta_p5;
  reg done_p5;
  reg [ST_PSTAT_W-1:0] pstat_p5;
  reg ipv6_p5;
  reg [7:0] proto_p5;
  reg [ADDR_W-1:0] src_p5;
  reg [ADDR_W-1:0] dst_p5;
  reg [OFFSET_W-1:0] offset_p5;
  reg fragment_p5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p5 <= 1'b0;
    end else begin
      valid_p5 <= valid_p4;
    end
  end

  always @(posedge clk) begin
    if (valid_p4) begin
      l4_p5       <= l4_bytes;
      length_p5   <= length_p4;
      ip_end_p5   <= ip_end_p4;
      meta_p5     <= meta_p4;
      done_p5     <= done_p4 || chain_long;
      pstat_p5    <= chain_long ? PSTAT_PARSE_ERR : pstat_p4;
      ipv6_p5     <= ipv6_p4;
      proto_p5    <= proto_p4;
      src_p5      <= src_p4;
      dst_p5      <= dst_p4;
      offset_p5   <= offset_p4;
      fragment_p5 <= fragment_p4 || (ipv6_p4 && (proto_p4 == PROTO_FRAGMENT));
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 6: TCP or UDP header, payload offset and length
  // ---------------------------------------------------------------------------

  wire [OFFSET_W-1:0] data_offset = {6'd0, l4_p5[12*8+4+:4], 2'b00};
  wire [OFFSET_W-1:0] tcp_fixed_end = offset_p5 + 12'd20;
  wire [OFFSET_W-1:0] tcp_end = offset_p5 + data_offset;
  wire [OFFSET_W-1:0] udp_end = offset_p5 + 12'd8;
  wire [ST_PSTAT_W-1:0] tcp_fixed_fit = fit_status(tcp_fixed_end, length_p5, ip_end_p5);
  wire [ST_PSTAT_W-1:0] tcp_fit = fit_status(tcp_end, length_p5, ip_end_p5);
  wire [ST_PSTAT_W-1:0] udp_fit = fit_status(udp_end, length_p5, ip_end_p5);
  wire is_tcp = (proto_p5 == PROTO_TCP);
  wire is_udp = (proto_p5 == PROTO_UDP);

  reg [ST_PSTAT_W-1:0] l4_pstat;
  reg l4_flowpkt;
  reg [OFFSET_W-1:0] l4_pay_off;

  always @* begin
    l4_pstat   = pstat_p5;
    l4_flowpkt = 1'b0;
    l4_pay_off = offset_p5;
    if (!done_p5) begin
      if ((!is_tcp && !is_udp) || fragment_p5) begin
        l4_pstat = PSTAT_NONFLOW;
      end else if (is_tcp) begin
        if (tcp_fixed_fit != PSTAT_OK) begin
          l4_pstat = tcp_fixed_fit;
        end else if (data_offset < 12'd20) begin
          l4_pstat = PSTAT_PARSE_ERR;
        end else if (tcp_fit != PSTAT_OK) begin
          l4_pstat = tcp_fit;
        end else begin
          l4_flowpkt = 1'b1;
          l4_pay_off = tcp_end;
        end
      end else begin
        if (udp_fit != PSTAT_OK) begin
          l4_pstat = udp_fit;
        end else begin
          l4_flowpkt = 1'b1;
          l4_pay_off = udp_end;
        end
      end
    end
  end

  wire [ST_PAY_LEN_W-1:0] l4_pay_len = ip_end_p5 - {5'd0, l4_pay_off};

  reg valid_p6;
  reg [META_W-1:0] meta_p6;
  reg [ST_PSTAT_W-1:0] pstat_p6;
  reg flowpkt_p6;
  reg ipv6_p6;
  reg [7:0] proto_p6;
  reg [ADDR_W-1:0] src_p6;
  reg [ADDR_W-1:0] dst_p6;
  reg [15:0] sport_p6;
  reg [15:0] dport_p6;
  reg [ST_PAY_OFF_W-1:0] pay_off_p6;
  reg [ST_PAY_LEN_W-1:0] pay_len_p6;
  reg [SEQ_W-1:0] tcp_seq_p6;
  reg [7:0] tcp_flags_p6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p6 <= 1'b0;
    end else begin
      valid_p6 <= valid_p5;
    end
  end

  // Ports, sequence, flags and payload fields only for flows
  always @(posedge clk) begin
    if (valid_p5) begin
      meta_p6 <= meta_p5;
      pstat_p6 <= l4_pstat;
      flowpkt_p6 <= l4_flowpkt;
      ipv6_p6 <= ipv6_p5;
      proto_p6 <= proto_p5;
      src_p6 <= src_p5;
      dst_p6 <= dst_p5;
      sport_p6 <= l4_flowpkt ? {l4_p5[0+:8], l4_p5[8+:8]} : 16'd0;
      dport_p6 <= l4_flowpkt ? {l4_p5[16+:8], l4_p5[24+:8]} : 16'd0;
      tcp_seq_p6   <= (l4_flowpkt && is_tcp) ?
          {l4_p5[32+:8], l4_p5[40+:8], l4_p5[48+:8], l4_p5[56+:8]} : {SEQ_W{1'b0}};
      tcp_flags_p6 <= (l4_flowpkt && is_tcp) ? l4_p5[13*8+:8] : 8'd0;
      pay_off_p6 <= l4_flowpkt ? l4_pay_off[ST_PAY_OFF_W-1:0] : {ST_PAY_OFF_W{1'b0}};
      pay_len_p6 <= l4_flowpkt ? l4_pay_len : {ST_PAY_LEN_W{1'b0}};
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 7: flow key and both hashes
  // ---------------------------------------------------------------------------

  wire [KEY_W-1:0] key = {ipv6_p6, proto_p6, dport_p6, sport_p6, dst_p6, src_p6};
  wire [HASH_IN_W-1:0] hash_in = {{(HASH_IN_W - KEY_W) {1'b0}}, key};

  mw_crc #(
      .DATA_W(HASH_IN_W),
      .POLY  (32'h1EDC6F41),
      .INIT  (32'hFFFFFFFF)
  ) u_hash1 (
      .data_in(hash_in),
      .crc_out(out_hash1)
  );

  mw_crc #(
      .DATA_W(HASH_IN_W),
      .POLY  (32'h04C11DB7),
      .INIT  (32'hFFFFFFFF)
  ) u_hash2 (
      .data_in(hash_in),
      .crc_out(out_hash2)
  );

  assign out_valid = valid_p6;
  assign out_pstat = pstat_p6;
  assign out_flowpkt = flowpkt_p6;
  assign out_key = key;
  assign out_pay_off = pay_off_p6;
  assign out_pay_len = pay_len_p6;
  assign out_tcp_seq = tcp_seq_p6;
  assign out_tcp_flags = tcp_flags_p6;
  assign out_meta = meta_p6;

endmodule
