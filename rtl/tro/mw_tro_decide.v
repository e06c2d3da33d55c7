// Decision of mw_tro in stage 3: action, scan range, events and the slice a packet leaves
//
// We place the segment against next from the flags that stage 2 registered,
// pick the action, and build the slice that the packet's good END will write.
// The held fields for an END whose drain cannot start are built here too, so
// that the END only chooses between registered values.
module mw_tro_decide (
    tro_type_s3,
    tro_data_s3,
    tro_slice_s3,
    tro_init_s3,
    tro_first_s3,
    tro_start_diff_s3,
    tro_end_diff_s3,
    tro_first_off_s3,
    tro_next_off_s3,
    tro_new_next_s3,
    tro_new_bytes_s3,
    tro_in_order_s3,
    tro_end_after_s3,
    tro_window_s3,
    tro_trim_s3,
    tro_fromq_s3,
    tro_cap,
    tro_lead,
    tro_cut,
    tro_covered,
    tro_held_overlap,
    tro_reached,
    tro_reached_zero,
    tro_dup,
    tro_skip,
    tro_hold_block,
    tro_pos_found,
    tro_pos,
    tro_e_dist,
    fail_mode,
    tick,
    tro_alloc_valid,
    tro_alloc_index,
    tro_draining,
    tro_dr_skip,
    tro_dr_timeout,
    tro_dr_open,
    tro_drain_room,
    tro_act,
    tro_reason,
    tro_disc,
    tro_anom,
    tro_scan_off,
    tro_scan_len,
    tro_stream_off,
    tro_commit,
    tro_hold,
    tro_hold_ask,
    tro_split,
    tro_events,
    tro_hold_events,
    tro_kept_slice,
    tro_owe_held,
    tro_new_dist_all,
    tro_epoch_chg,
    tro_want_drain,
    tro_owed_only,
    tro_defer_start,
    tro_has_slot,
    tro_reinj,
    tro_group,
    tro_held_valid,
    tro_held_idx
);
  parameter integer HOLD = 1;

  `include "mw_stream.vh"
  `include "mw_ctx.vh"
  `include "mw_tro_defs.vh"

  input wire [REC_TYPE_W-1:0] tro_type_s3;
  input wire [REC_DATA_W-1:0] tro_data_s3;
  input wire [SLICE_W-1:0] tro_slice_s3;
  input wire tro_init_s3;
  input wire [SEQ_W-1:0] tro_first_s3;
  input wire [SEQ_W-1:0] tro_start_diff_s3;
  input wire [15:0] tro_end_diff_s3;
  input wire [SEQ_W-1:0] tro_first_off_s3;
  input wire [SEQ_W-1:0] tro_next_off_s3;
  input wire [SEQ_W-1:0] tro_new_next_s3;
  input wire [LEN_W-1:0] tro_new_bytes_s3;
  input wire tro_in_order_s3;
  input wire tro_end_after_s3;
  input wire tro_window_s3;
  input wire [LEN_W-1:0] tro_trim_s3;
  input wire tro_fromq_s3;

  // Held entries, compared in stage 2
  input wire [LEN_W-1:0] tro_cap;
  input wire [LEN_W-1:0] tro_lead;
  input wire tro_cut;
  input wire tro_covered;
  input wire tro_held_overlap;
  input wire tro_reached;
  input wire tro_reached_zero;
  input wire tro_dup;
  input wire [LEN_W-1:0] tro_skip;
  input wire tro_hold_block;
  input wire tro_pos_found;
  input wire [1:0] tro_pos;
  input wire [63:0] tro_e_dist;

  input wire [15:0] fail_mode;
  input wire [15:0] tick;
  input wire tro_alloc_valid;
  input wire [HELD_IDX_W-1:0] tro_alloc_index;

  // Drain of the packet's slot
  input wire tro_draining;
  input wire tro_dr_skip;
  input wire tro_dr_timeout;
  input wire tro_dr_open;
  // A drain can start at the coming END: a free entry and mark room, or the
  // slot's own drain runs, and room in the job queue
  input wire tro_drain_room;

  output reg [ST_TRO_ACT_W-1:0] tro_act;
  output reg [ST_TRO_REASON_W-1:0] tro_reason;
  output reg tro_disc;
  output reg tro_anom;
  output reg [LEN_W-1:0] tro_scan_off;
  output reg [LEN_W-1:0] tro_scan_len;
  output reg [SEQ_W-1:0] tro_stream_off;
  output reg tro_commit;
  output reg tro_hold;
  output reg tro_hold_ask;
  output reg tro_split;
  output reg [6:0] tro_events;
  output reg [HEV_W-1:0] tro_hold_events;
  output reg [SLICE_W-1:0] tro_kept_slice;
  output reg [HELD_ALL_W-1:0] tro_owe_held;
  output reg [63:0] tro_new_dist_all;
  output wire tro_epoch_chg;
  output wire tro_want_drain;
  output wire tro_owed_only;
  output wire tro_defer_start;
  output wire tro_has_slot;
  output wire tro_reinj;
  output wire [GROUP_W-1:0] tro_group;
  output wire tro_held_valid;
  output wire [HELD_IDX_W-1:0] tro_held_idx;

  wire tro_hold_on = (HOLD != 0);
  wire tro_start_s3 = (tro_type_s3 == REC_START);

  // Packet fields
  wire [ST_FLW_STAT_W-1:0] tro_flw_stat = tro_data_s3[ST_FLW_STAT_LSB+:ST_FLW_STAT_W];
  assign tro_has_slot = (tro_flw_stat == FLW_HIT) || (tro_flw_stat == FLW_FILLED) ||
      (tro_flw_stat == FLW_NEW);
  wire tro_no_context = (tro_flw_stat == FLW_FULL) || (tro_flw_stat == FLW_DRAM_ERR);
  wire tro_tcp = (tro_data_s3[ST_PROTO_LSB+:8] == PROTO_TCP);
  assign tro_reinj = tro_data_s3[ST_REINJ_LSB];
  wire [LEN_W-1:0] tro_len = tro_data_s3[ST_PAY_LEN_LSB+:LEN_W];
  wire tro_len_big = (tro_data_s3[ST_PAY_LEN_LSB+LEN_W+:PAY_LEN_W-LEN_W] != {(PAY_LEN_W - LEN_W) {1'b0}});
  wire tro_empty = (tro_len == {LEN_W{1'b0}});
  assign tro_group = tro_data_s3[ST_HDR_GROUP_LSB+:GROUP_W];
  wire tro_closed = fail_mode[tro_group];
  wire tro_fin = tro_data_s3[ST_TCP_FLAGS_LSB+FLAG_FIN];
  wire tro_syn = tro_data_s3[ST_TCP_FLAGS_LSB+FLAG_SYN];
  wire tro_rst = tro_data_s3[ST_TCP_FLAGS_LSB+FLAG_RST];

  wire [EPOCH_W-1:0] tro_epoch = tro_data_s3[ST_EPOCH_LSB+:EPOCH_W];

  // Segment classes. The first segment of a flow is in order by definition.
  wire tro_in_order = tro_in_order_s3;
  wire tro_behind = !tro_init_s3 && tro_start_diff_s3[SEQ_W-1];
  wire tro_end_after = tro_end_after_s3;
  wire tro_overlap = tro_behind && tro_end_after;
  wire tro_old = tro_behind && !tro_end_after;
  wire [LEN_W-1:0] tro_trim = tro_trim_s3;

  // Current slice, with the first segment's base
  wire [CX_TCP_STATE_W-1:0] tro_state = tro_slice_s3[SL_STATE+:CX_TCP_STATE_W];
  wire [SEQ_W-1:0] tro_base = tro_init_s3 ? tro_first_s3 : tro_slice_s3[SL_BASE+:SEQ_W];
  wire [SEQ_W-1:0] tro_next = tro_init_s3 ? tro_first_s3 : tro_slice_s3[SL_NEXT+:SEQ_W];
  wire [SEQ_W-1:0] tro_first_off = tro_init_s3 ? {SEQ_W{1'b0}} : tro_first_off_s3;

  // Held fields of the slice
  assign tro_held_valid = tro_hold_on && tro_slice_s3[SL_HELD_VALID];
  assign tro_held_idx   = tro_slice_s3[SL_HELD_IDX+:HELD_IDX_W];
  wire [2:0] tro_held_cnt = tro_slice_s3[SL_HELD_CNT+:3];
  wire [3:0] tro_owed = tro_held_valid ? tro_slice_s3[SL_OWED+:OWED_W] : 4'd0;
  wire tro_any_owed = (tro_owed != 4'd0);

  wire [15:0] tro_gap = tro_start_diff_s3[15:0];
  wire tro_window = tro_window_s3;

  wire tro_timeout_frame;
  wire tro_can_hold = tro_hold_on && tro_window && tro_pos_found && !tro_hold_block &&
      (tro_held_valid || tro_alloc_valid) && !tro_timeout_frame;

  // Held entries start inside the new bytes of a segment at or over next.
  // Such a frame ends within the window, and its flow already holds.
  wire tro_from_next = tro_in_order || tro_overlap;
  wire tro_inside = tro_held_overlap || tro_cut;
  wire tro_can_split = tro_hold_on && tro_pos_found && tro_held_valid && !tro_timeout_frame;
  wire tro_plain = tro_held_overlap && (tro_lead == {LEN_W{1'b0}});

  // A START from mw_flw of a draining slot waits in the deferred queue
  assign tro_defer_start = tro_hold_on && tro_start_s3 && tro_has_slot && tro_draining &&
      !tro_reinj && !tro_fromq_s3;

  // Frames re-injected by a hold timeout take the fail mode, not another hold
  assign tro_timeout_frame = tro_reinj && tro_dr_timeout;
  wire tro_open_frame = tro_reinj && tro_dr_open;

  // Decision
  reg tro_advance_next;
  reg [SEQ_W-1:0] tro_set_next;
  reg tro_drain_all;
  reg tro_drain_wait;
  reg [16:0] tro_step;

  always @* begin
    tro_act = TRO_NOSCAN;
    tro_reason = TRO_RSN_NONE;
    tro_disc = 1'b0;
    tro_anom = 1'b0;
    tro_scan_off = {LEN_W{1'b0}};
    tro_scan_len = {LEN_W{1'b0}};
    tro_stream_off = {SEQ_W{1'b0}};
    tro_advance_next = 1'b0;
    tro_set_next = tro_new_next_s3;
    tro_commit = 1'b0;
    tro_hold = 1'b0;
    tro_hold_ask = 1'b0;
    tro_split = 1'b0;
    tro_drain_all = 1'b0;
    tro_drain_wait = 1'b0;
    tro_step = 17'd0;
    tro_events = 7'd0;
    tro_hold_events = {HEV_W{1'b0}};

    if (tro_len_big) begin
      // Only a truncated frame claims this much payload, and its END will be bad
      tro_act = TRO_NOSCAN;
    end else if (tro_no_context) begin
      // No flow state: the group's fail mode
      if (tro_closed) begin
        tro_act = TRO_DROP;
        tro_reason = (tro_flw_stat == FLW_FULL) ? TRO_RSN_TABLE_FULL : TRO_RSN_DRAM_ERR;
        tro_events[EV_FAIL_CLOSED] = 1'b1;
      end else begin
        tro_act = tro_empty ? TRO_NOSCAN : TRO_SCAN;
        tro_disc = !tro_empty;
        tro_scan_len = tro_len;
        tro_events[EV_FAIL_OPEN] = 1'b1;
      end
    end else if (tro_has_slot && !tro_tcp) begin
      // Each datagram alone
      tro_act = tro_empty ? TRO_NOSCAN : TRO_SCAN;
      tro_disc = !tro_empty;
      tro_scan_len = tro_len;
    end else if (tro_has_slot) begin
      tro_commit = 1'b1;
      tro_events[EV_RST] = tro_rst;
      if (tro_empty) begin
        // Flags only, and a FIN in order takes its sequence number
        tro_advance_next = tro_in_order && tro_fin;
        tro_step = {16'd0, tro_in_order && tro_fin};
      end else if (tro_from_next && tro_covered) begin
        // Every new byte lies in held entries from next on. The held copy wins
        // and this one is dropped, and its END asks for the drain.
        tro_act = TRO_DROP;
        tro_reason = TRO_RSN_HELD_COPY;
        tro_commit = 1'b0;
        tro_drain_wait = 1'b1;
        tro_events[EV_RETRANS] = 1'b1;
        tro_hold_events[HEV_HELD_COPY] = 1'b1;
      end else if (tro_from_next && tro_inside && tro_can_split) begin
        // Split resend or tail hold, pass 1: scan up to the nearest held entry
        // and hold the frame, which comes back after the entries. Its drain
        // must start at its own END, or it waits like a gap. With an entry at
        // next there is nothing to scan, and it is a plain hold.
        tro_hold_ask = 1'b1;
        tro_events[EV_ANOMALY] = 1'b1;
        if (!tro_drain_room) begin
          tro_act = TRO_DROP;
          tro_reason = TRO_RSN_OOO;
          tro_commit = 1'b0;
          tro_drain_wait = 1'b1;
          tro_hold_events[HEV_OVERFLOW] = 1'b1;
        end else if (tro_plain) begin
          tro_act = TRO_HOLD;
          tro_hold = 1'b1;
          tro_anom = 1'b1;
          tro_hold_events[HEV_HELD] = 1'b1;
        end else begin
          tro_act = TRO_SCAN;
          tro_hold = 1'b1;
          tro_split = 1'b1;
          tro_anom = 1'b1;
          tro_hold_events[HEV_HELD] = 1'b1;
          tro_scan_off = tro_in_order ? {LEN_W{1'b0}} : tro_trim;
          tro_scan_len = tro_lead;
          tro_stream_off = tro_in_order ? tro_first_off : tro_next_off_s3;
          tro_advance_next = 1'b1;
          tro_set_next = tro_next + {{(SEQ_W - LEN_W) {1'b0}}, tro_lead};
          tro_step = {{(17 - LEN_W) {1'b0}}, tro_lead};
        end
      end else if (tro_from_next && tro_plain && !tro_timeout_frame) begin
        // Held bytes at next and no free entry: the frame waits for the drain
        // like a gap does
        tro_act = TRO_DROP;
        tro_reason = TRO_RSN_OOO;
        tro_commit = 1'b0;
        tro_drain_wait = 1'b1;
        tro_events[EV_ANOMALY] = 1'b1;
        tro_hold_events[HEV_OVERFLOW] = 1'b1;
      end else if (tro_from_next && tro_inside) begin
        // No free entry for a frame over held entries: the frame wins under
        // either mode. It is scanned from next to its end, and the entries it
        // covers come back behind next as old data.
        tro_act = TRO_SCAN;
        tro_anom = 1'b1;
        tro_disc = tro_reinj && tro_dr_skip;
        tro_scan_off = tro_in_order ? {LEN_W{1'b0}} : tro_trim;
        tro_scan_len = tro_new_bytes_s3;
        tro_stream_off = tro_in_order ? tro_first_off : tro_next_off_s3;
        tro_advance_next = 1'b1;
        tro_drain_all = tro_held_valid;
        tro_step = {{(17 - LEN_W) {1'b0}}, tro_new_bytes_s3} + {16'd0, tro_fin};
        tro_events[EV_ANOMALY] = 1'b1;
        tro_hold_events[HEV_OVERFLOW] = tro_hold_on && !tro_timeout_frame;
      end else if (tro_from_next) begin
        // No held entry starts inside the new bytes
        tro_act = TRO_SCAN;
        tro_anom = tro_overlap;
        tro_scan_off = tro_in_order ? {LEN_W{1'b0}} : tro_trim;
        tro_scan_len = tro_cap;
        tro_stream_off = tro_in_order ? tro_first_off : tro_next_off_s3;
        tro_advance_next = 1'b1;
        tro_step = {{(17 - LEN_W) {1'b0}}, tro_cap} + {16'd0, tro_fin};
        // Frames of a fail-open timeout count as gaps, and the first one after
        // the skipped gap carries the discontinuity
        tro_disc = tro_reinj && tro_dr_skip;
        tro_events[EV_INORDER] = tro_in_order && !tro_open_frame;
        tro_events[EV_ANOMALY] = tro_overlap && !tro_open_frame;
        tro_events[EV_OOO] = tro_open_frame;
        tro_events[EV_FAIL_OPEN] = tro_open_frame;
      end else if (tro_old) begin
        tro_events[EV_RETRANS] = 1'b1;
      end else if (tro_dup || (tro_cut && (tro_cap <= tro_skip))) begin
        // Bytes already held, in one entry or in a run of them: the held copy
        // wins and this one is dropped. Its END asks for a drain that waits.
        tro_act = TRO_DROP;
        tro_reason = TRO_RSN_HELD_COPY;
        tro_commit = 1'b0;
        tro_drain_wait = 1'b1;
        tro_events[EV_RETRANS] = 1'b1;
        tro_hold_events[HEV_HELD_COPY] = 1'b1;
      end else if (tro_can_hold) begin
        tro_act = TRO_HOLD;
        tro_hold = 1'b1;
        tro_hold_ask = 1'b1;
        tro_events[EV_OOO] = 1'b1;
        tro_hold_events[HEV_HELD] = 1'b1;
      end else if (tro_reached_zero && !tro_timeout_frame) begin
        // Held bytes start at next, so the flow only waits for a drain entry.
        // A fail-open skip would pass those bytes unscanned although none is
        // missing, so under either mode the segment is dropped for the sender
        // to resend, and its END asks for the drain.
        tro_act = TRO_DROP;
        tro_reason = TRO_RSN_OOO;
        tro_commit = 1'b0;
        tro_drain_wait = 1'b1;
        tro_events[EV_OOO] = 1'b1;
        tro_hold_events[HEV_OVERFLOW] = 1'b1;
      end else if (tro_closed) begin
        // Gap, fail closed: dropped and no state change
        tro_act = TRO_DROP;
        tro_reason = TRO_RSN_OOO;
        tro_commit = 1'b0;
        tro_events[EV_OOO] = 1'b1;
        tro_events[EV_FAIL_CLOSED] = 1'b1;
        tro_hold_events[HEV_OVERFLOW] = tro_hold_on && !tro_timeout_frame;
        tro_hold_events[HEV_HELD_DROP] = tro_timeout_frame;
      end else begin
        // Gap, fail open: skip to the segment, scan to its end and release
        // what is held
        tro_act = TRO_SCAN;
        tro_disc = 1'b1;
        tro_scan_off = tro_skip;
        tro_scan_len = tro_len - tro_skip;
        tro_stream_off = tro_first_off + {{(SEQ_W - LEN_W) {1'b0}}, tro_skip};
        tro_advance_next = 1'b1;
        tro_drain_all = tro_held_valid;
        tro_step = tro_window ? {1'b0, tro_end_diff_s3} + {16'd0, tro_fin} : 17'h10000;
        tro_events[EV_OOO] = 1'b1;
        tro_events[EV_FAIL_OPEN] = 1'b1;
        tro_hold_events[HEV_OVERFLOW] = tro_hold_on && !tro_timeout_frame;
      end
    end
  end

  // The epoch change is decided here, in decision order, because deferred
  // packets pass mw_flw's lookup ahead of re-injected frames decided before them.
  // mw_ver keeps the saved chains at a packet that carries none, so a flagged
  // packet without chains leaves the stale mark, and the next carrying packet
  // is flagged too.
  wire tro_carry = (tro_act == TRO_SCAN) && tro_has_slot && tro_tcp &&
      (tro_scan_len != {LEN_W{1'b0}});
  wire tro_new_flow = tro_data_s3[ST_NEWFLOW_LSB];
  assign tro_epoch_chg = tro_has_slot && !tro_new_flow &&
      ((tro_slice_s3[SL_EPOCH+:EPOCH_W] != tro_epoch) || (tro_slice_s3[SL_STALE] && tro_carry));
  wire tro_stale = !tro_new_flow && !tro_carry && (tro_slice_s3[SL_STALE] || tro_epoch_chg);

  // A drain is wanted when next reaches a held entry, or while one is owed.
  // When only owed entries are due, the others stay held under the same index.
  wire tro_drain_reached = (tro_act == TRO_SCAN) ? tro_reached : tro_reached_zero;
  assign tro_want_drain = tro_held_valid && (tro_commit || tro_drain_wait) &&
      (tro_drain_all || tro_any_owed || tro_drain_reached);
  assign tro_owed_only = !tro_drain_all && !tro_drain_reached;

  // New TCP state; RST and FIN stay once seen
  reg [CX_TCP_STATE_W-1:0] tro_new_state;

  always @* begin
    if (tro_rst || (tro_state == TCP_RST)) begin
      tro_new_state = TCP_RST;
    end else if (tro_fin || (tro_state == TCP_FIN)) begin
      tro_new_state = TCP_FIN;
    end else if (tro_syn && (tro_init_s3 || (tro_state == TCP_SYN))) begin
      tro_new_state = TCP_SYN;
    end else begin
      tro_new_state = TCP_OPEN;
    end
  end

  // New slice, held entries kept; a hold adds its entry. A segment that starts
  // inside a held entry keeps only its bytes beyond it, and a split resend
  // its bytes from the last held entry inside it to the run or its end. A
  // tail hold has no bytes of its own. Its entry only ranks the frame in the
  // drain that its END always starts, so it never reaches the slot.
  wire [15:0] tro_hold_base = tro_held_overlap ? tro_next_off_s3[15:0] : tro_first_off_s3[15:0];
  wire [15:0] tro_hold_off = tro_hold_base + {{(16 - LEN_W) {1'b0}}, tro_skip};
  wire [LEN_W-1:0] tro_hold_len = (tro_held_overlap ? tro_cap : tro_len) - tro_skip;
  reg [SLICE_W-1:0] tro_new_slice;

  always @* begin
    tro_new_slice = tro_slice_s3;
    tro_new_slice[SL_STATE+:CX_TCP_STATE_W] = tro_new_state;
    tro_new_slice[SL_SEQ_VALID] = 1'b1;
    tro_new_slice[SL_BASE+:SEQ_W] = tro_base;
    tro_new_slice[SL_NEXT+:SEQ_W] = tro_advance_next ? tro_set_next : tro_next;
    tro_new_slice[SL_ANOM] = tro_slice_s3[SL_ANOM] || tro_anom;
    if (tro_hold) begin
      tro_new_slice[SL_HELD_VALID] = 1'b1;
      tro_new_slice[SL_HELD_CNT+:3] = tro_held_cnt + 3'd1;
      tro_new_slice[SL_HELD_E+HELD_E_W*tro_pos+:HELD_E_W] = {tro_hold_len, tro_hold_off};
      if (!tro_held_valid) begin
        tro_new_slice[SL_HELD_IDX+:HELD_IDX_W] = tro_alloc_index;
        tro_new_slice[SL_HOLD_TICK+:16] = tick;
        tro_new_slice[SL_HELD_CNT+:3] = 3'd1;
        tro_new_slice[SL_OWED+:OWED_W] = 4'd0;
      end
    end
  end

  // Every packet with a slot records its epoch at its good END, and only a
  // committing TCP segment changes the rest

  always @* begin
    tro_kept_slice = tro_commit ? tro_new_slice : tro_slice_s3;
    tro_kept_slice[SL_EPOCH+:EPOCH_W] = tro_epoch;
    tro_kept_slice[SL_STALE] = tro_stale;
  end

  // Distance of every entry after this packet, for the drain order
  reg [15:0] tro_new_dist[0:3];

  always @* begin : tro_dist
    integer i;
    for (i = 0; i < 4; i = i + 1) begin
      tro_new_dist[i] = tro_e_dist[16*i+:16];
    end
    // A frame held over entries comes back after every entry of the drain it starts
    if (tro_hold) begin
      tro_new_dist[tro_pos] = tro_from_next ? 16'hFFFF :
          tro_gap + {{(16 - LEN_W) {1'b0}}, tro_skip};
    end
    for (i = 0; i < 4; i = i + 1) begin
      tro_new_dist_all[16*i+:16] = tro_new_dist[i];
    end
  end

  // Held fields for an END whose drain cannot start. Entries that next has
  // passed wholly are marked owed, because their 16-bit offsets would soon
  // read as lying ahead of next. An entry that next now lies inside is cut
  // down to its bytes beyond next, so it keeps them from later copies.

  always @* begin : tro_owe
    integer i;
    reg [LEN_W-1:0] e_len;
    reg [15:0] e_skip;
    reg passed;
    reg straddles;
    tro_owe_held = tro_kept_slice[TCP_W+:HELD_ALL_W];
    for (i = 0; i < 4; i = i + 1) begin
      e_len = tro_kept_slice[SL_HELD_E+HELD_E_W*i+16+:LEN_W];
      e_skip = tro_step[15:0] - tro_new_dist[i];
      passed = tro_hold_on && tro_kept_slice[SL_HELD_VALID] && (e_len != {LEN_W{1'b0}}) &&
          ({1'b0, tro_new_dist[i]} < tro_step);
      straddles = passed && !tro_kept_slice[SL_OWED+i] &&
          ({2'b0, tro_new_dist[i]} + {4'd0, e_len} > {1'b0, tro_step});
      if (straddles) begin
        tro_owe_held[SL_HELD_E-TCP_W+HELD_E_W*i+:16] =
            tro_kept_slice[SL_HELD_E+HELD_E_W*i+:16] + e_skip;
        tro_owe_held[SL_HELD_E-TCP_W+HELD_E_W*i+16+:LEN_W] = e_len - e_skip[LEN_W-1:0];
      end else if (passed) begin
        tro_owe_held[SL_OWED-TCP_W+i] = 1'b1;
      end
    end
  end
endmodule
