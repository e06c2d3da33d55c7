// Hit-vector FIFO and candidate extraction in start-offset order.
// Each FIFO entry holds the candidate starts of one beat that had hits, as
// three 48-bit vectors, bit i for the start at beat offset - 15 + i. The
// window keeps the starts of the newest merged beat. A start is final once
// no later beat can add an earlier one, which is known from the next
// entry's offset or, with the FIFO empty, from the input position. Final
// starts leave one a cycle, lowest offset first and class 4 before 8 and 16.
module mw_ver_extract #(
    parameter integer POS_W = 13,
    parameter integer SEQ_W = 4,
    parameter integer HIT_DEPTH = 128,
    parameter integer HIT_ADDR_W = 7
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  push_valid,
    output wire                  push_ready,
    input  wire [         200:0] push_data,
    input  wire [          31:0] in_end_off,
    input  wire [     SEQ_W-1:0] in_seq,
    input  wire                  in_open,
    output wire                  alloc_valid,
    input  wire                  alloc_ready,
    input  wire [(1<<SEQ_W)-1:0] seq_ready,
    output wire                  alloc_marker,
    output wire [     SEQ_W-1:0] alloc_seq,
    output wire [           1:0] alloc_class,
    output wire [          31:0] alloc_off,
    output wire [     POS_W-1:0] alloc_ring,
    output wire                  busy,
    output wire [     POS_W-1:0] base_ring
);

  localparam integer ENTRY_W = 201;
  localparam integer WIN = 48;
  localparam integer ORDER_W = 4 * WIN;
  localparam integer E_STARTS_LSB = 0;
  localparam integer E_COUNT_LSB = 144;
  localparam integer E_RING_LSB = 150;
  localparam integer E_OFF_LSB = 163;
  localparam integer E_SEQ_LSB = 195;
  localparam integer E_HITS_LSB = 199;
  localparam integer E_END_LSB = 200;
  localparam [POS_W-1:0] BACK = 15;
  localparam [31:0] BACK_OFF = 15;
  localparam [31:0] WIN_OFF = 48;
  localparam [5:0] WIN_ALL = 6'd48;
  localparam [7:0] WIN_BITS = 8'd48;

  wire               head_valid;
  wire [ENTRY_W-1:0] head;
  wire               head_pop;
  wire [        7:0] unused_hit_count;

  mw_fifo_ram #(
      .WIDTH (ENTRY_W),
      .DEPTH (HIT_DEPTH),
      .ADDR_W(HIT_ADDR_W),
      .CNT_W (HIT_ADDR_W + 1)
  ) u_hits (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(push_valid),
      .wr_ready(push_ready),
      .wr_data (push_data),
      .rd_valid(head_valid),
      .rd_ready(head_pop),
      .rd_data (head),
      .count   (unused_hit_count)
  );

  wire [    143:0] head_starts = head[E_STARTS_LSB+:144];
  wire [      5:0] head_count = head[E_COUNT_LSB+:6];
  wire [POS_W-1:0] head_ring = head[E_RING_LSB+:POS_W];
  wire [     31:0] head_off = head[E_OFF_LSB+:32];
  wire [SEQ_W-1:0] head_seq = head[E_SEQ_LSB+:SEQ_W];
  wire             head_hits = head[E_HITS_LSB];
  wire             head_end = head[E_END_LSB];

  // Window state
  reg              current_valid;
  reg  [    143:0] window;
  reg  [     31:0] current_off;
  reg  [POS_W-1:0] current_ring;
  reg  [      5:0] current_count;
  reg  [SEQ_W-1:0] current_seq;
  reg              ending;
  reg  [POS_W-1:0] marker_ring;

  // Final limit
  wire [     31:0] head_distance = head_off - current_off;
  wire [     31:0] input_distance = in_end_off - current_off;
  // An end entry without starts at the head means no later beat of the
  // window's packet can add a start, so every start is final before the merge.
  wire             head_closes = head_valid && head_end && !head_hits;
  reg  [      5:0] final_limit;
  always @* begin
    if (ending || head_closes) begin
      final_limit = WIN_ALL;
    end else if (head_valid) begin
      final_limit = (head_distance >= WIN_OFF) ? WIN_ALL : head_distance[5:0];
    end else if (in_open && (in_seq == current_seq)) begin
      final_limit = (input_distance >= WIN_OFF) ? WIN_ALL : input_distance[5:0];
    end else begin
      final_limit = current_count;
    end
  end

  // Final starts, position-major
  reg [ORDER_W-1:0] order;
  integer i;
  always @* begin
    for (i = 0; i < WIN; i = i + 1) begin
      order[4*i]   = window[i] && (i < final_limit);
      order[4*i+1] = window[WIN+i] && (i < final_limit);
      order[4*i+2] = window[2*WIN+i] && (i < final_limit);
      order[4*i+3] = 1'b0;
    end
  end

  wire       found;
  wire [7:0] pick;

  // A priority chain over the 192 bits was mapped as a ripple of about 90 gates and missed
  // 2.5 ns, so the pick is a tree of pairs.
  mw_ver_pick #(
      .N(ORDER_W)
  ) u_pick (
      .vec  (order),
      .found(found),
      .index(pick)
  );

  wire [ORDER_W-1:0] pick_onehot = {{(ORDER_W - 1) {1'b0}}, 1'b1} << pick;
  // A packet's entries wait until its resumed chains are in the queue
  wire current_ready = alloc_ready && seq_ready[current_seq];
  wire head_ready = alloc_ready && seq_ready[head_seq];
  wire take = found && current_ready;
  wire [ORDER_W-1:0] order_left = take ? (order & ~pick_onehot) : order;
  wire finals_left = (order_left != {ORDER_W{1'b0}});
  wire [5:0] pick_pos = pick[7:2];
  wire [1:0] pick_class = pick[1:0];

  reg [143:0] window_left;
  always @* begin
    window_left = window;
    if (take) begin
      window_left[{2'b00, pick_class}*WIN_BITS+{2'b00, pick_pos}] = 1'b0;
    end
  end

  // A marker follows the last start of a packet. It takes the cycle in which
  // the next packet's first entry is merged, and an end entry that finds
  // nothing pending is turned into its marker at once.
  wire window_empty = (window_left == 144'd0);
  wire marker_ending = ending && !found && current_ready;
  wire merge = head_valid && (ending ? marker_ending : !finals_left);
  wire marker_direct = !ending && merge && !head_hits && window_empty && !take && head_ready;
  wire marker_now = marker_ending || marker_direct;
  assign head_pop = merge;

  // Merge of the next beat
  wire [5:0] shift = head_distance[5:0];
  wire shift_out = ending || !current_valid || (head_distance >= WIN_OFF);
  wire [WIN-1:0] kept0 = shift_out ? {WIN{1'b0}} : (window_left[0+:WIN] >> shift);
  wire [WIN-1:0] kept1 = shift_out ? {WIN{1'b0}} : (window_left[WIN+:WIN] >> shift);
  wire [WIN-1:0] kept2 = shift_out ? {WIN{1'b0}} : (window_left[2*WIN+:WIN] >> shift);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_valid <= 1'b0;
      window        <= 144'd0;
      ending        <= 1'b0;
    end else if (merge && head_hits) begin
      current_valid <= 1'b1;
      window        <= {kept2, kept1, kept0} | head_starts;
      ending        <= head_end;
    end else if (merge && (ending || marker_direct)) begin
      current_valid <= 1'b0;
      window        <= 144'd0;
      ending        <= ending;
    end else if (merge) begin
      window <= window_left;
      ending <= 1'b1;
    end else if (marker_now) begin
      current_valid <= 1'b0;
      window        <= 144'd0;
      ending        <= 1'b0;
    end else begin
      window <= window_left;
    end
  end

  always @(posedge clk) begin
    if (merge && head_hits) begin
      current_off   <= head_off;
      current_ring  <= head_ring;
      current_count <= head_count;
      current_seq   <= head_seq;
      marker_ring   <= head_ring + {{(POS_W - 6) {1'b0}}, head_count};
    end else if (merge) begin
      current_seq <= head_seq;
      marker_ring <= head_ring;
    end
  end

  // Queue allocation
  assign alloc_valid = take || marker_now;
  assign alloc_marker = !take;
  assign alloc_seq = marker_direct ? head_seq : current_seq;
  assign alloc_class = pick_class;
  assign alloc_off = current_off - BACK_OFF + {26'd0, pick_pos};
  assign alloc_ring = take ? (current_ring - BACK + {{(POS_W - 6) {1'b0}}, pick_pos}) : (marker_direct ? head_ring : marker_ring);

  // Oldest ring byte still wanted here. An empty window wants nothing, so a
  // long run of beats without hits does not hold the ring.
  wire window_pending = (window != 144'd0);
  assign busy = window_pending || head_valid;
  assign base_ring = window_pending ? (current_ring - BACK) : (head_ring - BACK);

endmodule
