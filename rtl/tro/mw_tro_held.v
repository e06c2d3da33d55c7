// Held entries of one flow against the segment being decided
//
// An entry keeps the low 16 bits of its stream offset and its length, and is
// empty when the length is zero. Its distance from next is taken modulo 2^16,
// which is exact because only segments that end within 64 KiB of next are
// held. An owed entry lies behind next, so its distance means nothing and it
// takes no part here beyond keeping its place. All four entries are compared
// at once.
module mw_tro_held #(
    parameter integer ENTRY_W = 30,
    parameter integer LEN_W   = 14
) (
    input  wire                 held_valid,
    input  wire [ENTRY_W*4-1:0] entries,
    input  wire [          3:0] owed,
    input  wire [         15:0] next_rel,
    input  wire [    LEN_W-1:0] new_bytes,
    input  wire [         15:0] gap,
    input  wire [    LEN_W-1:0] len,
    input  wire                 window,
    output reg  [    LEN_W-1:0] cap,
    output reg                  cut,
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

  always @* begin : held_decode
    integer i;
    for (i = 0; i < 4; i = i + 1) begin
      e_off[i] = entries[ENTRY_W*i+:16];
      e_len[i] = entries[ENTRY_W*i+16+:LEN_W];
      e_used[i] = held_valid && (e_len[i] != {LEN_W{1'b0}});
      e_valid[i] = e_used[i] && !owed[i];
      e_dist[i] = e_off[i] - next_rel;
      distance[16*i+:16] = e_dist[i];
    end
  end

  // An entry that starts inside the new bytes and ends beyond them keeps its
  // bytes, and the scan stops where it starts. An entry wholly inside is
  // overtaken by the new copy and is re-injected later as old data.
  always @* begin : held_cap
    integer i;
    cap = new_bytes;
    cut = 1'b0;
    for (i = 0; i < 4; i = i + 1) begin
      if (e_valid[i] && ({1'b0, e_dist[i]} < {3'd0, new_bytes}) &&
          ({1'b0, e_dist[i]} + {3'd0, e_len[i]} > {3'd0, new_bytes}) &&
          (e_dist[i][LEN_W-1:0] < cap)) begin
        cap = e_dist[i][LEN_W-1:0];
        cut = 1'b1;
      end
    end
  end

  // Entries overlapped by the scanned bytes, or at or behind the new next
  always @* begin : held_reach
    integer i;
    overlap = 1'b0;
    reached = 1'b0;
    reached_zero = 1'b0;
    for (i = 0; i < 4; i = i + 1) begin
      if (e_valid[i] && ({1'b0, e_dist[i]} < {3'd0, cap})) begin
        overlap = 1'b1;
      end
      if (e_valid[i] && ({1'b0, e_dist[i]} <= {3'd0, cap})) begin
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
    nearest = 16'hFFFF;
    for (i = 0; i < 4; i = i + 1) begin
      if (e_valid[i] && (e_dist[i] < nearest)) begin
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
