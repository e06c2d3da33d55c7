// Pending change of mw_tro: the decided slice of a START, written at its good END
//
// A START leaves its new slice and its held-segment work in registers, and
// the packet's END, the next record, applies them when its status is good.
// The END also ranks the held entries for a drain, clears them when the
// drain starts, and otherwise writes the owed marks and cut entries that the
// decision prepared. A FLUSH ranks the slot's own entries the same way.
module mw_tro_pend (
    clk,
    rst_n,
    tro_valid_s3,
    tro_fire_s3,
    tro_type_s3,
    tro_index_s3,
    tro_flow_s3,
    tro_good_s3,
    tro_slice_s3,
    tro_fromq_s3,
    tro_pos,
    tro_e_dist,
    tro_has_slot,
    tro_defer_start,
    tro_events,
    tro_hold_events,
    tro_hold,
    tro_held_valid,
    tro_alloc_fresh,
    tro_want_drain,
    tro_owed_only,
    tro_reinj,
    tro_group,
    tro_kept_slice,
    tro_owe_held,
    tro_new_dist_all,
    tro_rij_room,
    tro_draining,
    tro_dr_free_found,
    tro_pend_valid,
    tro_pend_slot,
    tro_pend_flow,
    tro_pend_group,
    tro_pend_idx,
    tro_pend_events,
    tro_pend_hold_events,
    tro_pend_hold,
    tro_pend_alloc,
    tro_pend_fresh,
    tro_pend_pos,
    tro_pend_drain,
    tro_pend_reinj,
    tro_pend_pass,
    tro_order,
    tro_order_cnt,
    tro_rank_live,
    tro_commit_slice,
    tro_commit_keep,
    tro_commit_part,
    tro_commit_clear,
    tro_end_fire,
    tro_good_end,
    tro_end_writes,
    tro_commit_drain,
    tro_partial,
    tro_rank_dist_all
);
  parameter integer SLOTS = 8192;
  parameter integer HOLD = 1;

  `include "mw_stream.vh"
  `include "mw_ctx.vh"
  `include "mw_tro_defs.vh"

  localparam integer SLOT_W = $clog2(SLOTS);

  input wire clk;
  input wire rst_n;

  // Stage 3 and its decision
  input wire tro_valid_s3;
  input wire tro_fire_s3;
  input wire [REC_TYPE_W-1:0] tro_type_s3;
  input wire [SLOT_W-1:0] tro_index_s3;
  input wire [REC_FLOW_W-1:0] tro_flow_s3;
  input wire tro_good_s3;
  input wire [SLICE_W-1:0] tro_slice_s3;
  input wire tro_fromq_s3;
  input wire [1:0] tro_pos;
  input wire [63:0] tro_e_dist;
  input wire tro_has_slot;
  input wire tro_defer_start;
  input wire [6:0] tro_events;
  input wire [HEV_W-1:0] tro_hold_events;
  input wire tro_hold;
  input wire tro_held_valid;
  input wire tro_alloc_fresh;
  input wire tro_want_drain;
  input wire tro_owed_only;
  input wire tro_reinj;
  input wire [GROUP_W-1:0] tro_group;
  input wire [SLICE_W-1:0] tro_kept_slice;
  input wire [HELD_ALL_W-1:0] tro_owe_held;
  input wire [63:0] tro_new_dist_all;

  // Drain entry of the slot and room for a drain job
  input wire tro_rij_room;
  input wire tro_draining;
  input wire tro_dr_free_found;

  output reg tro_pend_valid;
  output reg [SLOT_W-1:0] tro_pend_slot;
  output reg [REC_FLOW_W-1:0] tro_pend_flow;
  output reg [GROUP_W-1:0] tro_pend_group;
  output wire [HELD_IDX_W-1:0] tro_pend_idx;
  output reg [6:0] tro_pend_events;
  output reg [HEV_W-1:0] tro_pend_hold_events;
  output reg tro_pend_hold;
  output reg tro_pend_alloc;
  output reg tro_pend_fresh;
  output reg [1:0] tro_pend_pos;
  output reg tro_pend_drain;
  output reg tro_pend_reinj;
  output reg tro_pend_pass;
  output reg [7:0] tro_order;
  output reg [2:0] tro_order_cnt;
  output reg [2:0] tro_rank_live;
  output reg [SLICE_W-1:0] tro_commit_slice;
  output reg [SLICE_W-1:0] tro_commit_keep;
  output reg [SLICE_W-1:0] tro_commit_part;
  output reg [SLICE_W-1:0] tro_commit_clear;
  output wire tro_end_fire;
  output wire tro_good_end;
  output wire tro_end_writes;
  output wire tro_commit_drain;
  output wire tro_partial;
  output reg [67:0] tro_rank_dist_all;

  reg [SLICE_W-1:0] tro_pend_slice;
  reg tro_pend_defer;

  wire tro_hold_on = (HOLD != 0);
  wire tro_start_s3 = (tro_type_s3 == REC_START);
  wire tro_end_s3 = (tro_type_s3 == REC_END);
  wire tro_flush_s3 = (tro_type_s3 == REC_FLUSH);

  reg [HELD_ALL_W-1:0] tro_pend_owe;
  reg tro_pend_owed_only;
  reg [15:0] tro_pend_dist[0:3];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tro_pend_valid <= 1'b0;
      tro_pend_slot <= {SLOT_W{1'b0}};
      tro_pend_events <= 7'd0;
      tro_pend_hold_events <= {HEV_W{1'b0}};
      tro_pend_hold <= 1'b0;
      tro_pend_alloc <= 1'b0;
      tro_pend_fresh <= 1'b0;
      tro_pend_pos <= 2'd0;
      tro_pend_drain <= 1'b0;
      tro_pend_owed_only <= 1'b0;
      tro_pend_reinj <= 1'b0;
      tro_pend_defer <= 1'b0;
      tro_pend_pass <= 1'b0;
    end else if (tro_fire_s3 && tro_start_s3) begin
      tro_pend_valid <= tro_has_slot && !tro_defer_start;
      tro_pend_slot <= tro_index_s3;
      tro_pend_events <= tro_defer_start ? 7'd0 : tro_events;
      tro_pend_hold_events <= tro_defer_start ? {HEV_W{1'b0}} : tro_hold_events;
      tro_pend_hold <= tro_hold && !tro_defer_start;
      tro_pend_alloc <= tro_hold && !tro_held_valid;
      tro_pend_fresh <= tro_alloc_fresh;
      tro_pend_pos <= tro_pos;
      tro_pend_drain <= tro_want_drain && !tro_defer_start;
      tro_pend_owed_only <= tro_owed_only;
      tro_pend_reinj <= tro_reinj && tro_has_slot && tro_hold_on;
      tro_pend_defer <= tro_defer_start;
      tro_pend_pass <= tro_hold_on && tro_has_slot && !tro_fromq_s3;
    end
  end

  always @(posedge clk) begin : tro_pend_store
    integer i;
    if (tro_fire_s3 && tro_start_s3) begin
      tro_pend_slice <= tro_kept_slice;
      tro_pend_owe   <= tro_owe_held;
      tro_pend_flow  <= tro_flow_s3;
      tro_pend_group <= tro_group;
      for (i = 0; i < 4; i = i + 1) begin
        tro_pend_dist[i] <= tro_new_dist_all[16*i+:16];
      end
    end
  end

  assign tro_pend_idx = tro_pend_slice[SL_HELD_IDX+:HELD_IDX_W];

  assign tro_end_fire = tro_fire_s3 && tro_end_s3 && !tro_pend_defer;
  assign tro_good_end = tro_end_fire && tro_good_s3;

  // A good END that writes, without the stall, for the write data and the forward
  assign tro_end_writes = tro_valid_s3 && tro_end_s3 && !tro_pend_defer && tro_pend_valid &&
      tro_good_s3;
  // Drain order: held entries ranked by distance from next, of the pending
  // slice at an END or of the slot's own slice at a FLUSH. Owed entries lie
  // behind next and go first. A partial drain at an END takes the owed
  // entries alone and keeps the index for the others.
  wire [SLICE_W-1:0] tro_rank_slice = tro_flush_s3 ? tro_slice_s3 : tro_pend_slice;
  reg [3:0] tro_rank_used;
  reg [3:0] tro_rank_valid;
  reg [16:0] tro_rank_dist[0:3];
  reg [2:0] tro_rank[0:3];

  always @* begin : tro_ranking
    integer i;
    integer j;
    tro_order = 8'd0;
    tro_order_cnt = 3'd0;
    tro_rank_live = 3'd0;
    for (i = 0; i < 4; i = i + 1) begin
      tro_rank_used[i] = tro_rank_slice[SL_HELD_VALID] &&
          (tro_rank_slice[SL_HELD_E+HELD_E_W*i+16+:LEN_W] != {LEN_W{1'b0}});
      tro_rank_valid[i] = tro_rank_used[i] && (!tro_partial || tro_rank_slice[SL_OWED+i]);
      tro_rank_dist[i] = {
        !tro_rank_slice[SL_OWED+i], tro_flush_s3 ? tro_e_dist[16*i+:16] : tro_pend_dist[i]
      };
      if (tro_rank_used[i] && !tro_rank_slice[SL_OWED+i]) begin
        tro_rank_live = tro_rank_live + 3'd1;
      end
      tro_rank_dist_all[17*i+:17] = tro_rank_dist[i];
    end
    for (i = 0; i < 4; i = i + 1) begin
      tro_rank[i] = 3'd0;
      for (j = 0; j < 4; j = j + 1) begin
        if (tro_rank_valid[j] && ((tro_rank_dist[j] < tro_rank_dist[i]) ||
                                  ((tro_rank_dist[j] == tro_rank_dist[i]) && (j < i)))) begin
          tro_rank[i] = tro_rank[i] + 3'd1;
        end
      end
      if (tro_rank_valid[i]) begin
        tro_order[2*tro_rank[i][1:0]+:2] = i[1:0];
        tro_order_cnt = tro_order_cnt + 3'd1;
      end
    end
  end


  // Partial at an END whose drain is due to owed entries alone while others are held
  wire [3:0] tro_pend_used_live = {
    tro_pend_slice[SL_HELD_E+HELD_E_W*3+16+:LEN_W] != {LEN_W{1'b0}},
    tro_pend_slice[SL_HELD_E+HELD_E_W*2+16+:LEN_W] != {LEN_W{1'b0}},
    tro_pend_slice[SL_HELD_E+HELD_E_W*1+16+:LEN_W] != {LEN_W{1'b0}},
    tro_pend_slice[SL_HELD_E+16+:LEN_W] != {LEN_W{1'b0}}
  } & ~tro_pend_slice[SL_OWED+:OWED_W];
  assign tro_partial = !tro_flush_s3 && tro_pend_owed_only && (tro_pend_used_live != 4'd0);

  // Slice written at a good END: with the held entries cleared if they drain,
  // and with the owed marks and cuts if they do not. The clear is the drain
  // start without the stall, which is part of the write enable, to keep the
  // decision off the RAM write data.
  assign tro_commit_drain = tro_end_writes && tro_pend_drain && tro_rij_room &&
      (tro_draining || tro_dr_free_found);

  // Held fields of a partial drain: the owed entries leave, the others stay
  reg [HELD_ALL_W-1:0] tro_partial_held;

  always @* begin : tro_partial_fields
    integer i;
    tro_partial_held = tro_pend_slice[TCP_W+:HELD_ALL_W];
    for (i = 0; i < 4; i = i + 1) begin
      if (tro_pend_slice[SL_OWED+i]) begin
        tro_partial_held[SL_HELD_E-TCP_W+HELD_E_W*i+:HELD_E_W] = {HELD_E_W{1'b0}};
      end
    end
    tro_partial_held[SL_OWED-TCP_W+:OWED_W] = 4'd0;
    tro_partial_held[SL_HELD_CNT-TCP_W+:3]  = tro_rank_live;
  end

  // The three slices an END can write come straight from registers, and the
  // drain start picks one. mw_tro_pipe forwards each of them on its own.
  always @* begin
    tro_commit_keep = tro_pend_slice;
    tro_commit_keep[TCP_W+:HELD_ALL_W] = tro_pend_owe;
    tro_commit_part = tro_pend_slice;
    tro_commit_part[TCP_W+:HELD_ALL_W] = tro_partial_held;
    tro_commit_clear = tro_pend_slice;
    tro_commit_clear[TCP_W+:HELD_ALL_W] = {HELD_ALL_W{1'b0}};
    if (!tro_commit_drain) begin
      tro_commit_slice = tro_commit_keep;
    end else if (tro_partial) begin
      tro_commit_slice = tro_commit_part;
    end else begin
      tro_commit_slice = tro_commit_clear;
    end
  end

endmodule
