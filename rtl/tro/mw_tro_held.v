// Held entries of one flow against the segment being decided
//
// An entry keeps the low 16 bits of its stream offset and its length, and is
// empty when the length is zero. Its distance from next is taken modulo 2^16,
// which is exact because only segments that end within 64 KiB of next are
// held. An owed entry lies behind next, so its distance means nothing and it
// takes no part here beyond keeping its place. The distances, ends and
// pairwise order come ready from mw_tro_order, so only the compares against
// the segment, the run and the picks are left for stage 2.
module mw_tro_held #(
    parameter integer LEN_W = 14
) (
    input  wire [      3:0] used,
    input  wire [      3:0] valid,
    input  wire [     63:0] distance,
    input  wire [     67:0] ends,
    input  wire [     15:0] closer,
    input  wire [     15:0] longer,
    input  wire [     15:0] joins,
    input  wire             from_next,
    input  wire [LEN_W-1:0] new_bytes,
    input  wire [     15:0] gap,
    input  wire [LEN_W-1:0] len,
    input  wire [     15:0] end_gap,
    input  wire             window,
    input  wire             start_near,
    output reg  [LEN_W-1:0] cap,
    output reg  [LEN_W-1:0] lead,
    output reg              cut,
    output reg  [LEN_W-1:0] skip,
    output reg              covered,
    output reg              overlap,
    output reg              reached,
    output reg              reached_zero,
    output reg              dup,
    output reg              hold_block,
    output reg              pos_found,
    output reg  [      1:0] pos,
    output reg  [     15:0] nearest
);

  wire [3:0] e_used = used;
  wire [3:0] e_valid = valid;
  reg [15:0] e_dist[0:3];
  reg [16:0] e_end[0:3];
  reg [3:0] e_closer[0:3];
  reg [3:0] e_longer[0:3];
  reg [3:0] e_joins[0:3];

  // Start and end of each entry from where the scan range is counted, so
  // that the picks below need no subtract after them
  reg [LEN_W-1:0] e_rel_start[0:3];
  reg [LEN_W-1:0] e_rel_end[0:3];

  always @* begin : held_unpack
    integer i;
    reg [LEN_W-1:0] origin;
    origin = from_next ? {LEN_W{1'b0}} : gap[LEN_W-1:0];
    for (i = 0; i < 4; i = i + 1) begin
      e_dist[i] = distance[16*i+:16];
      e_end[i] = ends[17*i+:17];
      e_closer[i] = closer[4*i+:4];
      e_longer[i] = longer[4*i+:4];
      e_joins[i] = joins[4*i+:4];
      e_rel_start[i] = e_dist[i][LEN_W-1:0] - origin;
      e_rel_end[i] = e_end[i][LEN_W-1:0] - origin;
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
    reg [LEN_W-1:0] run_rel;
    reg [LEN_W-1:0] skip_rel;
    run_start = 16'd0;
    run_rel = {LEN_W{1'b0}};
    skip_rel = {LEN_W{1'b0}};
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
        run_rel   = e_rel_start[i];
      end
      win = skipped[i];
      for (j = 0; j < 4; j = j + 1) begin
        if ((j != i) && skipped[j] && !e_longer[i][j]) begin
          win = 1'b0;
        end
      end
      if (win) begin
        skip_rel = e_rel_end[i];
      end
    end
    if (cut) begin
      cap = run_rel;
    end else begin
      cap = from_next ? new_bytes : len;
    end
    skip = skip_rel;
    covered = from_next && cut && !overlap && (run_start == 16'd0);
    hold_block = (e_member != 4'd0);
  end

  // Start of the nearest entry inside the new bytes, where pass 1 of a split
  // resend stops
  always @* begin : held_lead
    integer i;
    integer j;
    reg win;
    lead = {LEN_W{1'b0}};
    for (i = 0; i < 4; i = i + 1) begin
      win = e_member[i];
      for (j = 0; j < 4; j = j + 1) begin
        if ((j != i) && e_member[j] && !e_closer[i][j]) begin
          win = 1'b0;
        end
      end
      if (win) begin
        lead = e_rel_start[i];
      end
    end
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
