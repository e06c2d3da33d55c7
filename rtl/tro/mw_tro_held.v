// Held entries of one flow against the segment being decided
//
// An entry keeps the low 16 bits of its stream offset and its length, and is
// empty when the length is zero. Its distance from next is taken modulo 2^16,
// which is exact because only segments that end within 64 KiB of next are
// held. An owed entry lies behind next, so its distance means nothing and it
// takes no part here beyond keeping its place. This runs in stage 2, so every
// pick over the four entries is made from pairwise compares of their
// distances, which do not wait for the segment's new bytes.
module mw_tro_held #(
    parameter integer ENTRY_W = 30,
    parameter integer LEN_W   = 14
) (
    input  wire                 held_valid,
    input  wire [ENTRY_W*4-1:0] entries,
    input  wire [          3:0] owed,
    input  wire [         15:0] next_seq,
    input  wire [         15:0] base_seq,
    input  wire [    LEN_W-1:0] new_bytes,
    input  wire [         15:0] gap,
    input  wire [    LEN_W-1:0] len,
    input  wire                 window,
    output reg  [    LEN_W-1:0] cap,
    output reg                  cut,
    output reg                  covered,
    output reg                  overlap,
    output reg                  reached,
    output reg                  reached_zero,
    output reg                  dup,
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
  reg [3:0] e_before_new;
  reg [3:0] e_reach_new;
  reg [3:0] e_cand;
  reg [3:0] e_closer[0:3];

  // Distance from next: offset minus (next - base), in one sum
  always @* begin : held_decode
    integer i;
    for (i = 0; i < 4; i = i + 1) begin
      e_off[i] = entries[ENTRY_W*i+:16];
      e_len[i] = entries[ENTRY_W*i+16+:LEN_W];
      e_used[i] = held_valid && (e_len[i] != {LEN_W{1'b0}});
      e_valid[i] = e_used[i] && !owed[i];
      e_dist[i] = e_off[i] + base_seq - next_seq;
      distance[16*i+:16] = e_dist[i];
    end
  end

  // Entry i is nearer than entry j, ties to the lower index
  always @* begin : held_order
    integer i;
    integer j;
    for (i = 0; i < 4; i = i + 1) begin
      for (j = 0; j < 4; j = j + 1) begin
        e_closer[i][j] = (e_dist[i] < e_dist[j]) || ((e_dist[i] == e_dist[j]) && (i < j));
      end
    end
  end

  // An entry that starts inside the new bytes and ends beyond them keeps its
  // bytes, and the scan stops where the nearest such entry starts. An entry
  // wholly inside is overtaken by the new copy and is re-injected later as
  // old data. New bytes that all lie in an entry at next are covered by it.
  always @* begin : held_cap
    integer i;
    integer j;
    reg win;
    cap = new_bytes;
    cut = 1'b0;
    covered = 1'b0;
    for (i = 0; i < 4; i = i + 1) begin
      e_before_new[i] = ({1'b0, e_dist[i]} < {3'd0, new_bytes});
      e_reach_new[i] = ({1'b0, e_dist[i]} <= {3'd0, new_bytes});
      e_cand[i] = e_valid[i] && e_before_new[i] &&
          ({1'b0, e_dist[i]} + {3'd0, e_len[i]} > {3'd0, new_bytes});
    end
    for (i = 0; i < 4; i = i + 1) begin
      win = e_cand[i];
      for (j = 0; j < 4; j = j + 1) begin
        if ((j != i) && e_cand[j] && !e_closer[i][j]) begin
          win = 1'b0;
        end
      end
      if (win) begin
        cap = e_dist[i][LEN_W-1:0];
        cut = 1'b1;
      end
      if (e_valid[i] && (e_dist[i] == 16'd0) && (e_len[i] >= new_bytes)) begin
        covered = 1'b1;
      end
    end
  end

  // Entries overlapped by the scanned bytes, or at or behind the new next
  always @* begin : held_reach
    integer i;
    integer j;
    reg below_cap;
    overlap = 1'b0;
    reached = 1'b0;
    reached_zero = 1'b0;
    for (i = 0; i < 4; i = i + 1) begin
      below_cap = e_valid[i] && e_before_new[i];
      for (j = 0; j < 4; j = j + 1) begin
        if (e_cand[j] && !(e_dist[i] < e_dist[j])) begin
          below_cap = 1'b0;
        end
      end
      if (below_cap) begin
        overlap = 1'b1;
      end
      if ((e_valid[i] && e_reach_new[i]) || e_cand[i]) begin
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
          ({1'b0, gap} + {3'd0, len} <= {1'b0, e_dist[i]} + {3'd0, e_len[i]})) begin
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
