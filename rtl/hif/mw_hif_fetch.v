// Mirror descriptors read ahead of the copies into an on-chip store
//
// We read posted descriptors in bursts of up to eight slots as soon as the
// store has room for the whole burst, and keep them in a RAM FIFO in slot
// order. The room counts the beats still in flight, so every R beat finds a
// place and the read channel never waits.
module mw_hif_fetch (
    clk,
    rst_n,
    ar_valid,
    ar_ready,
    ar_addr,
    ar_len,
    r_valid,
    r_data,
    r_resp,
    desc_valid,
    desc_ready,
    desc_data,
    mirror_base,
    mirror_size_log2,
    mirror_post,
    fetch_open,
    beats_open
);

  `include "mw_mem_if.vh"

  parameter integer STORE_DEPTH = 64;

  localparam integer STORE_ADDR_W = $clog2(STORE_DEPTH);
  localparam integer OPEN_W = STORE_ADDR_W + 1;
  localparam [OPEN_W-1:0] OPEN_FULL = STORE_DEPTH[OPEN_W-1:0];
  localparam [OPEN_W-1:0] OPEN_ONE = 1;
  localparam [4:0] SIZE_LOG2_MAX = 5'd15;
  localparam integer SLOT_W = 15;
  localparam integer DESC_LSB = 5;
  localparam integer BUF_LSB = 8;
  localparam integer LINE_W = HOST_ADDR_W - DESC_LSB;
  localparam integer BURST_W = 4;
  localparam [BURST_W-1:0] BURST_MAX = 4'd8;

  // 4 KiB holds 128 descriptor slots
  localparam integer PAGE_SLOT_W = 7;
  localparam [PAGE_SLOT_W:0] PAGE_SLOTS = 8'd128;

  // Store entry: read error, buffer size, buffer address bits 63:8
  localparam integer DESC_W = 1 + 16 + HOST_ADDR_W - BUF_LSB;

  input wire clk;
  input wire rst_n;

  // Descriptor reads
  output reg ar_valid;
  input wire ar_ready;
  output reg [HOST_ADDR_W-1:0] ar_addr;
  output reg [2:0] ar_len;
  input wire r_valid;
  input wire [HOST_DATA_W-1:0] r_data;
  input wire [1:0] r_resp;

  // Head of the store
  output wire desc_valid;
  input wire desc_ready;
  output wire [DESC_W-1:0] desc_data;

  // Ring
  input wire [63:0] mirror_base;
  input wire [4:0] mirror_size_log2;
  input wire [15:0] mirror_post;

  // Descriptors held or in flight, and beats in flight
  output reg [OPEN_W-1:0] fetch_open;
  output reg [OPEN_W-1:0] beats_open;

  reg fetch_running;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_running <= 1'b0;
    end else begin
      fetch_running <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Burst size

  reg [15:0] fetch_index;

  wire [4:0] fetch_size_log2 = (mirror_size_log2 > SIZE_LOG2_MAX) ? SIZE_LOG2_MAX : mirror_size_log2;
  wire [16:0] fetch_size = 17'd1 << fetch_size_log2;
  wire [15:0] fetch_slot_mask = fetch_size[15:0] - 16'd1;
  wire [SLOT_W-1:0] fetch_slot = fetch_index[SLOT_W-1:0] & fetch_slot_mask[SLOT_W-1:0];

  // A count past the ring size means software moved MIRROR_POST back
  wire [15:0] fetch_unread = mirror_post - fetch_index;
  wire fetch_posted = (fetch_unread != 16'd0) && ({1'b0, fetch_unread} <= fetch_size);

  wire [16:0] fetch_to_end = fetch_size - {2'd0, fetch_slot};

  // The base is taken as 32-byte aligned, its low bits are ignored
  wire [LINE_W-1:0] fetch_line =
      mirror_base[HOST_ADDR_W-1:DESC_LSB] + {{(LINE_W - SLOT_W) {1'b0}}, fetch_slot};
  wire [PAGE_SLOT_W:0] fetch_to_page = PAGE_SLOTS - {1'b0, fetch_line[PAGE_SLOT_W-1:0]};

  wire [BURST_W-1:0] fetch_unread_cap = (fetch_unread >= 16'd8) ? BURST_MAX : fetch_unread[BURST_W-1:0];
  wire [BURST_W-1:0] fetch_end_cap = (fetch_to_end >= 17'd8) ? BURST_MAX : fetch_to_end[BURST_W-1:0];
  wire [BURST_W-1:0] fetch_page_cap = (fetch_to_page >= 8'd8) ? BURST_MAX : fetch_to_page[BURST_W-1:0];
  wire [BURST_W-1:0] fetch_first_cap = (fetch_end_cap < fetch_page_cap) ? fetch_end_cap : fetch_page_cap;
  wire [BURST_W-1:0] fetch_burst = (fetch_unread_cap < fetch_first_cap) ? fetch_unread_cap : fetch_first_cap;

  wire [OPEN_W-1:0] fetch_room = OPEN_FULL - fetch_open;
  wire fetch_issue = fetch_running && !ar_valid && fetch_posted &&
      ({{(OPEN_W - BURST_W) {1'b0}}, fetch_burst} <= fetch_room);

  // ---------------------------------------------------------------------------
  // Read address and counts

  wire fetch_r_take = r_valid && (beats_open != {OPEN_W{1'b0}});
  wire fetch_pop = desc_valid && desc_ready;
  wire [OPEN_W-1:0] fetch_added = fetch_issue ? {{(OPEN_W - BURST_W) {1'b0}}, fetch_burst} : {OPEN_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid <= 1'b0;
      ar_addr <= {HOST_ADDR_W{1'b0}};
      ar_len <= 3'd0;
      fetch_index <= 16'd0;
      fetch_open <= {OPEN_W{1'b0}};
      beats_open <= {OPEN_W{1'b0}};
    end else begin
      if (fetch_issue) begin
        ar_valid <= 1'b1;
        ar_addr <= {fetch_line, {DESC_LSB{1'b0}}};
        ar_len <= fetch_burst[2:0] - 3'd1;
        fetch_index <= fetch_index + {12'd0, fetch_burst};
      end else if (ar_ready) begin
        ar_valid <= 1'b0;
      end
      fetch_open <= fetch_open + fetch_added - (fetch_pop ? OPEN_ONE : {OPEN_W{1'b0}});
      beats_open <= beats_open + fetch_added - (fetch_r_take ? OPEN_ONE : {OPEN_W{1'b0}});
    end
  end

  // ---------------------------------------------------------------------------
  // Store

  wire fetch_error = (r_resp != 2'b00);
  wire [DESC_W-1:0] fetch_entry = {fetch_error, r_data[79:64], r_data[HOST_ADDR_W-1:BUF_LSB]};
  wire fetch_store_ready;
  wire [OPEN_W-1:0] fetch_store_count;

  mw_fifo_ram #(
      .WIDTH (DESC_W),
      .DEPTH (STORE_DEPTH),
      .ADDR_W(STORE_ADDR_W),
      .CNT_W (OPEN_W)
  ) u_store (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(fetch_r_take),
      .wr_ready(fetch_store_ready),
      .wr_data (fetch_entry),
      .rd_valid(desc_valid),
      .rd_ready(desc_ready),
      .rd_data (desc_data),
      .count   (fetch_store_count)
  );

  // The descriptor's upper bytes are reserved. The bound checker reads the
  // store's ready and count.
  /* verilator lint_off UNUSEDSIGNAL */
  wire fetch_unused = &{
    1'b0,
    r_data[HOST_DATA_W-1:80],
    r_data[BUF_LSB-1:0],
    fetch_slot_mask[15:SLOT_W],
    fetch_store_ready,
    fetch_store_count,
    mirror_base[DESC_LSB-1:0]
  };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
