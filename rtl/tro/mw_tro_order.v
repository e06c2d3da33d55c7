// Stage-2 compares of a segment against one candidate slice
//
// We compute these for the slice read from the RAM and, in parallel, for
// every slice that stage 3 may be writing, so that the forward picks
// finished results instead of feeding the slice through the compares. The
// held entries are ordered pairwise here (distances, ends and joins), which
// needs the slice alone.
module mw_tro_order (
    slice,
    first,
    seg_end,
    len,
    newflow,
    ahead
);
  parameter integer HOLD = 1;

  `include "mw_stream.vh"
  `include "mw_ctx.vh"
  `include "mw_tro_defs.vh"

  input wire [SLICE_W-1:0] slice;
  input wire [SEQ_W-1:0] first;
  input wire [SEQ_W-1:0] seg_end;
  input wire [LEN_W-1:0] len;
  input wire newflow;
  output reg [AHEAD_W-1:0] ahead;

  wire [SEQ_W-1:0] next_seq = slice[SL_NEXT+:SEQ_W];
  wire [SEQ_W-1:0] base_seq = slice[SL_BASE+:SEQ_W];
  wire init = !slice[SL_SEQ_VALID] || newflow;

  // Segment against next, modulo 2^32
  wire [SEQ_W-1:0] start_diff = first - next_seq;
  wire [SEQ_W-1:0] end_diff = seg_end - next_seq;
  wire in_order = init || (first == next_seq);
  wire end_after = !end_diff[SEQ_W-1] && (end_diff != {SEQ_W{1'b0}});
  wire window = (end_diff[SEQ_W-1:16] == {(SEQ_W - 16) {1'b0}});
  wire from_next = in_order || start_diff[SEQ_W-1];
  wire start_near = (start_diff[SEQ_W-1:16] == {(SEQ_W - 16) {1'b0}});
  wire [LEN_W-1:0] new_bytes = in_order ? len : end_diff[LEN_W-1:0];

  // Held entries: distance from next in one sum, then pairwise order
  wire held_valid = (HOLD != 0) && slice[SL_HELD_VALID];
  reg [15:0] e_off[0:3];
  reg [LEN_W-1:0] e_len[0:3];
  reg [3:0] e_used;
  reg [3:0] e_valid;
  reg [15:0] e_dist[0:3];
  reg [16:0] e_end[0:3];
  reg [3:0] e_closer[0:3];
  reg [3:0] e_longer[0:3];
  reg [3:0] e_joins[0:3];

  always @* begin : order_entries
    integer i;
    integer j;
    for (i = 0; i < 4; i = i + 1) begin
      e_off[i]   = slice[SL_HELD_E+HELD_E_W*i+:16];
      e_len[i]   = slice[SL_HELD_E+HELD_E_W*i+16+:LEN_W];
      e_used[i]  = held_valid && (e_len[i] != {LEN_W{1'b0}});
      e_valid[i] = e_used[i] && !slice[SL_OWED+i];
      e_dist[i]  = e_off[i] + base_seq[15:0] - next_seq[15:0];
      e_end[i]   = {1'b0, e_dist[i]} + {3'd0, e_len[i]};
    end

    // Ties go to the lower index. Entry j joins entry i when it starts at or
    // before the end of i and ends beyond it.
    for (i = 0; i < 4; i = i + 1) begin
      for (j = 0; j < 4; j = j + 1) begin
        e_closer[i][j] = (e_dist[i] < e_dist[j]) || ((e_dist[i] == e_dist[j]) && (i < j));
        e_longer[i][j] = (e_end[i] > e_end[j]) || ((e_end[i] == e_end[j]) && (i < j));
        e_joins[i][j]  = ({1'b0, e_dist[j]} <= e_end[i]) && (e_end[j] > e_end[i]);
      end
    end
  end

  // Pack
  always @* begin : order_pack
    integer i;
    ahead = {AHEAD_W{1'b0}};
    ahead[AH_INIT] = init;
    ahead[AH_START_DIFF+:SEQ_W] = start_diff;
    ahead[AH_END_DIFF+:16] = end_diff[15:0];
    ahead[AH_FIRST_OFF+:SEQ_W] = first - base_seq;
    ahead[AH_NEXT_OFF+:SEQ_W] = next_seq - base_seq;
    ahead[AH_IN_ORDER] = in_order;
    ahead[AH_END_AFTER] = end_after;
    ahead[AH_WINDOW] = window;
    ahead[AH_TRIM+:LEN_W] = next_seq[LEN_W-1:0] - first[LEN_W-1:0];
    ahead[AH_FROM_NEXT] = from_next;
    ahead[AH_NEAR] = start_near;
    ahead[AH_NEW_BYTES+:LEN_W] = new_bytes;
    ahead[AH_USED+:4] = e_used;
    ahead[AH_VALID+:4] = e_valid;
    for (i = 0; i < 4; i = i + 1) begin
      ahead[AH_DIST+16*i+:16] = e_dist[i];
      ahead[AH_ENDS+17*i+:17] = e_end[i];
      ahead[AH_CLOSER+4*i+:4] = e_closer[i];
      ahead[AH_LONGER+4*i+:4] = e_longer[i];
      ahead[AH_JOINS+4*i+:4]  = e_joins[i];
    end
  end

endmodule
