// Held entries of one flow against the segment being decided
//
// An entry keeps the low 16 bits of its stream offset and its length, and is
// empty when the length is zero. Its distance from next is taken modulo 2^16,
// which is exact because only segments that end within 64 KiB of next are
// held. An owed entry lies behind next, so its distance means nothing and it
// takes no part here beyond keeping its place. This runs in stage 2, so every
// pick over the four entries is made from pairwise compares of their
// distances and ends, which do not wait for the segment's bytes.
module mw_tro_held #(
    parameter integer ENTRY_W = 30,
    parameter integer LEN_W   = 14
) (
    input  wire                 held_valid,
    input  wire [ENTRY_W*4-1:0] entries,
    input  wire [          3:0] owed,
    input  wire [         15:0] next_seq,
    input  wire [         15:0] base_seq,
    input  wire                 from_next,
    input  wire [    LEN_W-1:0] new_bytes,
    input  wire [         15:0] gap,
    input  wire [    LEN_W-1:0] len,
    input  wire [         15:0] end_gap,
    input  wire                 window,
    input  wire                 start_near,
    output reg  [    LEN_W-1:0] cap,
    output reg                  cut,
    output reg  [    LEN_W-1:0] skip,
    output reg                  covered,
    output reg                  overlap,
    output reg                  reached,
    output reg                  reached_zero,
    output reg                  dup,
    output reg                  hold_block,
    output reg                  pos_found,
    output reg  [          1:0] pos,
    output reg  [         63:0] distance,
    output reg  [         15:0] nearest
);

  reg [15:0] e_off[0:3];
  reg [LEN_W-1:0] e_len[0:3];
  reg [3:0] e_used;
  reg [3:0] e_valid;
  reg [15:0] e_dist[0:3];
  reg [16:0] e_end[0:3];
  reg [3:0] e_closer[0:3];
  reg [3:0] e_longer[0:3];
  reg [3:0] e_joins[0:3];

  // Distance from next: offset minus (next - base), in one sum
  always @* begin : held_decode
    integer i;
    for (i = 0; i < 4; i = i + 1) begin
      e_off[i] = entries[ENTRY_W*i+:16];
      e_len[i] = entries[ENTRY_W*i+16+:LEN_W];
      e_used[i] = held_valid && (e_len[i] != {LEN_W{1'b0}});
      e_valid[i] = e_used[i] && !owed[i];
      e_dist[i] = e_off[i] + base_seq - next_seq;
      e_end[i] = {1'b0, e_dist[i]} + {3'd0, e_len[i]};
      distance[16*i+:16] = e_dist[i];
    end
  end

  // Pairwise order of starts and ends, ties to the lower index. Entry j joins
  // entry i when it starts at or before the end of i and ends beyond it.
  always @* begin : held_order
    integer i;
    integer j;
    for (i = 0; i < 4; i = i + 1) begin
      for (j = 0; j < 4; j = j + 1) begin
        e_closer[i][j] = (e_dist[i] < e_dist[j]) || ((e_dist[i] == e_dist[j]) && (i < j));
        e_longer[i][j] = (e_end[i] > e_end[j]) || ((e_end[i] == e_end[j]) && (i < j));
        e_joins[i][j]  = ({1'b0, e_dist[j]} <= e_end[i]) && (e_end[j] > e_end[i]);
      end
    end
  end

  // Entries that start inside the bytes to be scanned: the new bytes of a
  // segment at or over next, or the bytes after the first one of a segment
  // beyond next. Those that reach the segment end, directly or through a
  // chain of joined entries, form the run that stops the scan. The others
  // lie before the run and are overtaken.
  reg [16:0] span_lo;
  reg [16:0] span_hi;
  reg [ 3:0] e_member;
  reg [ 3:0] e_run;
  reg [ 3:0] e_before;
  reg [ 3:0] e_holds_start;

  always @* begin : held_run
    integer i;
    integer j;
    integer k;
    reg joined;
    span_lo = from_next ? 17'd0 : {1'b0, gap} + 17'd1;
    span_hi = from_next ? {3'd0, new_bytes} : (window ? {1'b0, end_gap} : 17'h10000);
    for (i = 0; i < 4; i = i + 1) begin
      e_member[i] = e_valid[i] && (from_next || start_near) && ({1'b0, e_dist[i]} >= span_lo) &&
          ({1'b0, e_dist[i]} < span_hi);
      e_run[i] = e_member[i] && (e_end[i] >= span_hi);
    end
    for (k = 0; k < 3; k = k + 1) begin
      for (i = 0; i < 4; i = i + 1) begin
        joined = 1'b0;
        for (j = 0; j < 4; j = j + 1) begin
          if ((j != i) && e_run[j] && e_joins[i][j]) begin
            joined = 1'b1;
          end
        end
        e_run[i] = e_run[i] || (e_member[i] && joined);
      end
    end
    for (i = 0; i < 4; i = i + 1) begin
      e_before[i] = e_member[i] && !e_run[i];
      e_holds_start[i] = !from_next && start_near && e_valid[i] && (e_dist[i] <= gap) &&
          (e_end[i] > {1'b0, gap});
    end
  end

  // The scan stops where the run starts and begins after the farthest end of
  // the entries before it, or of those that the segment starts inside
  always @* begin : held_cap
    integer i;
    integer j;
    reg win;
    reg [3:0] skipped;
    reg [15:0] run_start;
    reg [LEN_W-1:0] skip_end;
    run_start = 16'd0;
    skip_end = from_next ? {LEN_W{1'b0}} : gap[LEN_W-1:0];
    skipped = e_before | e_holds_start;
    cut = (e_run != 4'd0);
    overlap = from_next && (e_before != 4'd0);
    for (i = 0; i < 4; i = i + 1) begin
      win = e_run[i];
      for (j = 0; j < 4; j = j + 1) begin
        if ((j != i) && e_run[j] && !e_closer[i][j]) begin
          win = 1'b0;
        end
      end
      if (win) begin
        run_start = e_dist[i];
      end
      win = skipped[i];
      for (j = 0; j < 4; j = j + 1) begin
        if ((j != i) && skipped[j] && !e_longer[i][j]) begin
          win = 1'b0;
        end
      end
      if (win) begin
        skip_end = e_end[i][LEN_W-1:0];
      end
    end
    if (from_next) begin
      cap  = cut ? run_start[LEN_W-1:0] : new_bytes;
      skip = skip_end;
    end else begin
      cap  = cut ? run_start[LEN_W-1:0] - gap[LEN_W-1:0] : len;
      skip = skip_end - gap[LEN_W-1:0];
    end
    covered = from_next && cut && !overlap && (run_start == 16'd0);
    hold_block = (e_member != 4'd0);
  end

  // Entries at or behind the new next
  always @* begin : held_reach
    integer i;
    reached = 1'b0;
    reached_zero = 1'b0;
    for (i = 0; i < 4; i = i + 1) begin
      if (e_valid[i] && ({1'b0, e_dist[i]} <= {3'd0, new_bytes})) begin
        reached = 1'b1;
      end
      if (e_valid[i] && (e_dist[i] == 16'd0)) begin
        reached_zero = 1'b1;
      end
    end
  end

  // Distance to the nearest held entry, where a timeout skips to
  always @* begin : held_nearest
    integer i;
    integer j;
    reg win;
    nearest = 16'hFFFF;
    for (i = 0; i < 4; i = i + 1) begin
      win = e_valid[i];
      for (j = 0; j < 4; j = j + 1) begin
        if ((j != i) && e_valid[j] && !e_closer[i][j]) begin
          win = 1'b0;
        end
      end
      if (win) begin
        nearest = e_dist[i];
      end
    end
  end

  // A segment beyond next: a copy of held bytes, or a free entry for it
  always @* begin : held_beyond
    integer i;
    dup = 1'b0;
    pos_found = 1'b0;
    pos = 2'd0;
    for (i = 0; i < 4; i = i + 1) begin
      if (window && e_valid[i] && (e_dist[i] <= gap) &&
          ({1'b0, gap} + {3'd0, len} <= e_end[i])) begin
        dup = 1'b1;
      end
    end
    for (i = 3; i >= 0; i = i - 1) begin
      if (!e_used[i]) begin
        pos_found = 1'b1;
        pos = i[1:0];
      end
    end
  end

endmodule
