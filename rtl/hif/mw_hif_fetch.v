// Mirror descriptors read ahead of the copies into an on-chip store
//
// We read posted descriptors in bursts of up to eight slots as soon as the
// store has room for the whole burst. The store is a RAM addressed by the
// slot index modulo its depth, so the descriptors read past a MIRROR_POST
// moved back are discarded by moving the write index back, and the R beats
// of their reads still in flight are dropped as they arrive.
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
    mirror_taken,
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
  input wire [15:0] mirror_taken;

  // Descriptors held or in flight, and beats in flight
  output wire [OPEN_W-1:0] fetch_open;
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
  // Read target

  reg [15:0] fetch_index;
  reg [15:0] fetch_written;
  reg [15:0] fetch_popped;

  wire [4:0] fetch_size_log2 = (mirror_size_log2 > SIZE_LOG2_MAX) ? SIZE_LOG2_MAX : mirror_size_log2;
  wire [16:0] fetch_size = 17'd1 << fetch_size_log2;
  wire [15:0] fetch_slot_mask = fetch_size[15:0] - 16'd1;
  wire [SLOT_W-1:0] fetch_slot = fetch_index[SLOT_W-1:0] & fetch_slot_mask[SLOT_W-1:0];

  // We read up to max(MIRROR_POST, taken). A copy taken before MIRROR_POST
  // moved back still gets its descriptor, and anything read past the target
  // is discarded.
  wire [15:0] fetch_post_ahead = mirror_post - mirror_taken;
  wire fetch_post_used = (fetch_post_ahead != 16'd0) && ({1'b0, fetch_post_ahead} <= fetch_size);
  wire [15:0] fetch_target = fetch_post_used ? mirror_post : mirror_taken;

  wire [15:0] fetch_unread = fetch_target - fetch_index;
  wire fetch_posted = (fetch_unread != 16'd0) && ({1'b0, fetch_unread} <= fetch_size);
  wire [15:0] fetch_excess = fetch_index - fetch_target;
  wire fetch_discard = (fetch_excess != 16'd0) && (fetch_excess <= {9'd0, OPEN_FULL});

  // ---------------------------------------------------------------------------
  // Burst size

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

  // Beats in flight that are still wanted come ahead of the discarded ones.
  // No read is issued until the discarded beats are all in, so the two never
  // interleave.
  wire [15:0] fetch_good_count = fetch_index - fetch_written;
  wire [OPEN_W-1:0] fetch_good = fetch_good_count[OPEN_W-1:0];
  wire fetch_clean = (beats_open == fetch_good);

  wire [15:0] fetch_open_count = fetch_index - fetch_popped;
  assign fetch_open = fetch_open_count[OPEN_W-1:0];

  wire [OPEN_W-1:0] fetch_room = OPEN_FULL - fetch_open;
  wire fetch_issue = fetch_running && !ar_valid && fetch_posted && fetch_clean &&
      ({{(OPEN_W - BURST_W) {1'b0}}, fetch_burst} <= fetch_room);

  // ---------------------------------------------------------------------------
  // Read address and counts

  wire fetch_r_take = r_valid && (beats_open != {OPEN_W{1'b0}});
  wire fetch_r_good = fetch_r_take && (fetch_written != fetch_index);
  wire fetch_pop = desc_valid && desc_ready;
  wire [OPEN_W-1:0] fetch_added = fetch_issue ? {{(OPEN_W - BURST_W) {1'b0}}, fetch_burst} : {OPEN_W{1'b0}};

  wire [15:0] fetch_written_next = fetch_written + {15'd0, fetch_r_good};
  wire [15:0] fetch_written_excess = fetch_written_next - fetch_target;
  wire fetch_written_cut = fetch_discard && (fetch_written_excess != 16'd0) &&
      (fetch_written_excess <= {9'd0, OPEN_FULL});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid <= 1'b0;
      ar_addr <= {HOST_ADDR_W{1'b0}};
      ar_len <= 3'd0;
      fetch_index <= 16'd0;
      fetch_written <= 16'd0;
      fetch_popped <= 16'd0;
      beats_open <= {OPEN_W{1'b0}};
    end else begin
      if (fetch_issue) begin
        ar_valid <= 1'b1;
        ar_addr  <= {fetch_line, {DESC_LSB{1'b0}}};
        ar_len   <= fetch_burst[2:0] - 3'd1;
      end else if (ar_ready) begin
        ar_valid <= 1'b0;
      end

      if (fetch_discard) begin
        fetch_index <= fetch_target;
      end else if (fetch_issue) begin
        fetch_index <= fetch_index + {12'd0, fetch_burst};
      end

      fetch_written <= fetch_written_cut ? fetch_target : fetch_written_next;
      if (fetch_pop) fetch_popped <= fetch_popped + 16'd1;
      beats_open <= beats_open + fetch_added - (fetch_r_take ? OPEN_ONE : {OPEN_W{1'b0}});
    end
  end

  // ---------------------------------------------------------------------------
  // Store

  wire fetch_error = (r_resp != 2'b00);
  wire [DESC_W-1:0] fetch_entry = {fetch_error, r_data[79:64], r_data[HOST_ADDR_W-1:BUF_LSB]};

  // The head is read every cycle at the slot it will hold next. The word is
  // good only when that slot was written in an earlier cycle, because a read
  // of the address being written returns the old data.
  wire [15:0] fetch_head_next = fetch_popped + {15'd0, fetch_pop};
  reg fetch_head_loaded;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_head_loaded <= 1'b0;
    end else begin
      fetch_head_loaded <= (fetch_head_next != fetch_written);
    end
  end

  // The store holds the slots from the head up to the write index
  wire [15:0] fetch_held_count = fetch_written - fetch_popped;
  wire [OPEN_W-1:0] fetch_held = fetch_held_count[OPEN_W-1:0];

  assign desc_valid = fetch_head_loaded && (fetch_held != {OPEN_W{1'b0}});

  mw_ram_1r1w #(
      .WIDTH (DESC_W),
      .DEPTH (STORE_DEPTH),
      .ADDR_W(STORE_ADDR_W)
  ) u_store (
      .clk    (clk),
      .rd_en  (fetch_running),
      .rd_addr(fetch_head_next[STORE_ADDR_W-1:0]),
      .rd_data(desc_data),
      .wr_en  (fetch_r_good),
      .wr_addr(fetch_written[STORE_ADDR_W-1:0]),
      .wr_data(fetch_entry)
  );

  // The descriptor's upper bytes are reserved. The bound checker reads the
  // held count.
  /* verilator lint_off UNUSEDSIGNAL */
  wire fetch_unused = &{
    1'b0,
    r_data[HOST_DATA_W-1:80],
    r_data[BUF_LSB-1:0],
    fetch_slot_mask[15:SLOT_W],
    fetch_open_count[15:OPEN_W],
    fetch_good_count[15:OPEN_W],
    fetch_held_count[15:OPEN_W],
    fetch_held,
    mirror_base[DESC_LSB-1:0]
  };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
