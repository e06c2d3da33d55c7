// Checker of TCP ordering: handshakes, packet order and the scan range

// One file holds the checkers of mw_tro's blocks.
/* verilator lint_off DECLFILENAME */

module mw_tro_chk #(
    parameter int SLOT_W = 13,
    parameter int HOLD   = 1
) (
    input logic clk,
    input logic rst_n,

    input logic          up_valid,
    input logic          up_ready,
    input logic [   2:0] up_type,
    input logic          dn_valid,
    input logic          dn_ready,
    input logic [   2:0] dn_type,
    input logic [  12:0] dn_slot,
    input logic [  23:0] dn_flow,
    input logic [   7:0] dn_tag,
    input logic [1023:0] dn_data,
    input logic          mem_rd_valid,
    input logic          mem_wr_valid,
    input logic          mem_wdat_valid,
    input logic          pbf_req_valid,
    input logic          free_valid,
    input logic          rij_valid,
    input logic          drain_valid,
    input logic          flush_valid,
    input logic          flush_ready,
    input logic          init_done,
    input logic [   7:0] evt,
    input logic [   1:0] hold_evt,
    input logic          mem_wr_ready,
    input logic [  39:0] mem_wr_addr,
    input logic          mem_rd_ready,
    input logic [  39:0] mem_rd_addr,
    input logic [   7:0] mem_rd_len,
    input logic          pbf_req_ready,
    input logic          free_ready,
    input logic          rij_ready,
    input logic [ 511:0] rij_data,
    input logic          rij_last,
    input logic [   1:0] drain_kind,

    // Internal: write-back and the pending change
    input logic              tro_wr_en,
    input logic [SLOT_W-1:0] tro_wr_slot,
    input logic              tro_fire_s3,
    input logic              tro_end_s3,
    input logic              tro_pend_valid,
    input logic [SLOT_W-1:0] tro_pend_slot,

    // Internal: held entries written back, drain starts
    input logic [235:0] tro_wr_data,
    input logic         tro_drain_new,
    input logic         tro_drain_go,
    input logic         tro_good_end,

    // Internal: drain order, deferred queue and the release of deferred packets
    input logic        tro_pend_drain,
    input logic [ 7:0] tro_order,
    input logic [ 2:0] tro_order_cnt,
    input logic [16:0] tro_pend_dist0,
    input logic [16:0] tro_pend_dist1,
    input logic [16:0] tro_pend_dist2,
    input logic [16:0] tro_pend_dist3,
    input logic        tro_rij_room,
    input logic        tro_dr_free_found,
    input logic        tro_end_dr_hit,
    input logic        tro_defer_s3,
    input logic        tro_defer_room,
    input logic        tro_valid_s3,
    input logic        tro_start_s3,
    input logic        tro_fromq_s3,
    input logic        tro_draining,
    input logic [ 3:0] tro_left_at,
    input logic        tro_flush_fire,
    input logic        tro_hold_wait,
    input logic        tro_out_ready,
    input logic        tro_advance,
    input logic        tro_msg_wait,

    // Internal: the stage-3 decision against the slice it reads
    input logic [235:0] tro_slice_s3,
    input logic         tro_has_slot,
    input logic [  2:0] tro_dec_act,
    input logic [ 15:0] tro_dec_stream,
    input logic [ 13:0] tro_dec_scan_len,
    input logic         tro_dec_overflow,
    // Internal: the hold of the START at its END
    input logic         tro_pend_hold,
    input logic [  1:0] tro_pend_pos,

    // Internal: an index freed by a stale FLUSH
    input logic tro_flush_stale,
    input logic tro_stale_wait
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  localparam logic [2:0] RecStart = 3'd0;
  localparam logic [2:0] RecEnd = 3'd1;
  localparam int ActLsb = 716;
  localparam int DiscLsb = 719;
  localparam int ReasonLsb = 721;
  localparam int ScanOffLsb = 725;
  localparam int ScanLenLsb = 739;
  localparam int PayLenLsb = 361;
  localparam int SplitLsb = 787;
  localparam int AnomLsb = 720;
  localparam logic [2:0] TroScan = 3'd0;
  localparam logic [2:0] TroNoscan = 3'd1;
  localparam logic [2:0] TroDrop = 3'd2;
  localparam logic [2:0] TroHold = 3'd3;
  localparam int HeldValid = 69;
  localparam int HeldCnt = 69 + 151;
  localparam int HeldE = 69 + 31;

  logic up_fire;
  logic dn_fire;
  logic [2:0] act;
  logic [13:0] scan_off;
  logic [13:0] scan_len;
  logic [13:0] pay_len;

  assign up_fire = up_valid && up_ready;
  assign dn_fire = dn_valid && dn_ready;
  assign act = dn_data[ActLsb+:3];
  assign scan_off = dn_data[ScanOffLsb+:14];
  assign scan_len = dn_data[ScanLenLsb+:14];
  assign pay_len = dn_data[PayLenLsb+:14];

  // Closed until ready to run
  a_closed_in_init :
  assert property (!init_done |-> !up_ready);

  // Output handshake
  a_dn_hold :
  assert property (dn_valid && !dn_ready |=> dn_valid && $stable(
      dn_type
  ) && $stable(
      dn_slot
  ) && $stable(
      dn_flow
  ) && $stable(
      dn_tag
  ) && $stable(
      dn_data
  ));

  // Records leave packet-serial: after a START comes its END
  logic in_packet;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_packet <= 1'b0;
    end else if (dn_fire) begin
      in_packet <= (dn_type == RecStart);
    end
  end

  a_end_after_start :
  assert property (dn_valid && in_packet |-> dn_type == RecEnd);
  a_no_stray_end :
  assert property (dn_valid && !in_packet |-> dn_type != RecEnd);

  // Decision fields
  a_act_known :
  assert property (dn_valid && dn_type == RecStart |->
      act inside {TroScan, TroNoscan, TroDrop} || (HOLD != 0 && act == TroHold));
  a_scan_in_payload :
  assert property (dn_valid && dn_type == RecStart && act == TroScan |->
      scan_len != 0 && {1'b0, scan_off} + {1'b0, scan_len} <= {1'b0, pay_len});
  a_noscan_empty :
  assert property (dn_valid && dn_type == RecStart && act != TroScan |->
      scan_len == 0 && scan_off == 0 && !dn_data[DiscLsb]);
  // Pass 1 of a split resend is a scan with the anomaly flag and no discontinuity
  a_split_scan :
  assert property (dn_valid && dn_type == RecStart && dn_data[SplitLsb] |->
      act == TroScan && dn_data[AnomLsb] && !dn_data[DiscLsb] && HOLD != 0);
  a_drop_reason :
  assert property (dn_valid && dn_type == RecStart |->
      (act == TroDrop) == (dn_data[ReasonLsb+:4] != 4'd0));

  // A packet's change is written only at its END, to its own slot
  a_commit_at_end :
  assert property (tro_wr_en && tro_end_s3 |-> tro_fire_s3 && tro_pend_valid &&
      tro_wr_slot == tro_pend_slot);

  // Without HOLD the held-segment ports stay idle
  a_held_idle :
  assert property (HOLD == 0 |-> !mem_rd_valid && !mem_wr_valid && !mem_wdat_valid &&
      !pbf_req_valid && !free_valid && !rij_valid && !drain_valid && !flush_valid);
  a_flush_hold :
  assert property (flush_valid && !flush_ready |=> flush_valid);

  // Held-segment handshakes
  a_mem_wr_hold :
  assert property (mem_wr_valid && !mem_wr_ready |=> mem_wr_valid && $stable(mem_wr_addr));
  a_mem_rd_hold :
  assert property (mem_rd_valid && !mem_rd_ready |=> mem_rd_valid && $stable(
      mem_rd_addr
  ) && $stable(
      mem_rd_len
  ));
  a_mem_rd_4k :
  assert property (mem_rd_valid |-> {1'b0, mem_rd_addr[11:6]} + {1'b0, mem_rd_len[5:0]} < 8'd64 &&
      mem_rd_len < 8'd64);
  a_pbf_req_hold :
  assert property (pbf_req_valid && !pbf_req_ready |=> pbf_req_valid);
  a_free_hold :
  assert property (free_valid && !free_ready |=> free_valid);
  a_rij_hold :
  assert property (rij_valid && !rij_ready |=> rij_valid && $stable(rij_data) && $stable(rij_last));
  // The held-segment events of mw_tro are one pulse each
  a_hold_evt_one :
  assert property (!(hold_evt[0] && hold_evt[1]));

  a_drain_kind :
  assert property (drain_valid |-> drain_kind != 2'd3);

  // At most four held entries, the count matching the entries
  logic [2:0] wr_held;
  always_comb begin
    wr_held = 3'd0;
    for (int k = 0; k < 4; k++) begin
      if (tro_wr_data[HeldValid] && tro_wr_data[HeldE+30*k+16+:14] != 14'd0) wr_held += 3'd1;
    end
  end
  a_held_at_most_four :
  assert property (HOLD != 0 && tro_wr_en && tro_wr_data[HeldValid] |->
      tro_wr_data[HeldCnt+:3] <= 3'd4 &&
      tro_wr_data[HeldCnt+:3] == wr_held);

  // An owed mark sits only on a held entry
  localparam int HeldOwed = 69 + 154;
  logic owed_on_entry;
  always_comb begin
    owed_on_entry = 1'b1;
    for (int k = 0; k < 4; k++) begin
      if (tro_wr_data[HeldOwed+k] &&
          !(tro_wr_data[HeldValid] && tro_wr_data[HeldE+30*k+16+:14] != 14'd0)) begin
        owed_on_entry = 1'b0;
      end
    end
  end
  a_owed_on_entry :
  assert property (HOLD != 0 && tro_wr_en |-> owed_on_entry);

  // Held entries never share a byte, and a scan never covers a held byte, so
  // every held byte is scanned from its first copy or not at all. A segment
  // that overflows the held entries (a fail-open gap, or a frame over held
  // entries with no free entry) is scanned on to its end, and wins for those
  // bytes.
  function automatic logic ranges_meet(input logic [15:0] a_off, input logic [13:0] a_len,
                                       input logic [15:0] b_off, input logic [13:0] b_len);
    logic [15:0] a_to_b;
    logic [15:0] b_to_a;
    a_to_b = b_off - a_off;
    b_to_a = a_off - b_off;
    return a_len != 14'd0 && b_len != 14'd0 && (a_to_b < {2'b0, a_len} || b_to_a < {2'b0, b_len});
  endfunction

  function automatic logic live_entry(input logic [235:0] slice, input int k);
    return slice[HeldValid] && !slice[HeldOwed+k] && slice[HeldE+30*k+16+:14] != 14'd0;
  endfunction

  logic held_apart;
  logic scan_clear;
  logic [15:0] wr_off[4];
  logic [13:0] wr_len[4];
  logic [15:0] s3_off[4];
  logic [13:0] s3_len[4];
  always_comb begin
    for (int k = 0; k < 4; k++) begin
      wr_off[k] = tro_wr_data[HeldE+30*k+:16];
      wr_len[k] = live_entry(tro_wr_data, k) ? tro_wr_data[HeldE+30*k+16+:14] : 14'd0;
      s3_off[k] = tro_slice_s3[HeldE+30*k+:16];
      s3_len[k] = live_entry(tro_slice_s3, k) ? tro_slice_s3[HeldE+30*k+16+:14] : 14'd0;
    end
    held_apart = 1'b1;
    scan_clear = 1'b1;
    for (int i = 0; i < 4; i++) begin
      for (int j = i + 1; j < 4; j++) begin
        if (ranges_meet(wr_off[i], wr_len[i], wr_off[j], wr_len[j])) held_apart = 1'b0;
      end
      if (ranges_meet(s3_off[i], s3_len[i], tro_dec_stream, tro_dec_scan_len)) begin
        scan_clear = 1'b0;
      end
    end
  end

  a_held_apart :
  assert property (HOLD != 0 && tro_wr_en |-> held_apart);
  // A packet without a slot has no slice of its own, and the RAM then
  // returns whatever its slot field addresses
  a_scan_not_held :
  assert property (HOLD != 0 && tro_valid_s3 && tro_start_s3 && tro_has_slot && !tro_defer_s3 &&
      tro_dec_act == TroScan && !tro_dec_overflow |-> scan_clear);

  // The index of a stale FLUSH has gone to the allocator before the next one
  a_stale_one :
  assert property (!(tro_flush_stale && tro_stale_wait));

  // Held frames leave for re-injection in sequence order, owed ones first
  logic [16:0] pend_dist[4];
  assign pend_dist[0] = tro_pend_dist0;
  assign pend_dist[1] = tro_pend_dist1;
  assign pend_dist[2] = tro_pend_dist2;
  assign pend_dist[3] = tro_pend_dist3;
  logic order_sorted;
  always_comb begin
    order_sorted = 1'b1;
    for (int k = 0; k + 1 < 4; k++) begin
      if (k + 1 < int'(tro_order_cnt) &&
          pend_dist[tro_order[2*k+:2]] > pend_dist[tro_order[2*(k+1)+:2]]) begin
        order_sorted = 1'b0;
      end
    end
  end
  a_drain_in_sequence :
  assert property (tro_drain_go |-> order_sorted && tro_order_cnt != 3'd0 && tro_order_cnt <= 3'd4);

  // A frame held over entries ranks last, and it is held only when its drain
  // starts at its good END, so its entry never stays in the slice
  a_last_drains :
  assert property (HOLD != 0 && tro_good_end && tro_pend_hold &&
      pend_dist[tro_pend_pos][15:0] == 16'hFFFF |-> tro_drain_go);

  // A drain that has an entry never waits for room in the job queue
  a_rij_room :
  assert property (tro_good_end && tro_pend_drain && (tro_end_dr_hit || tro_dr_free_found) |->
      tro_rij_room);

  // The deferred queue is sized never to fill, because a full queue could hold up the
  // re-injected frames that would empty it
  a_defer_room :
  assert property (tro_valid_s3 && tro_defer_s3 |-> tro_defer_room);

  // A packet taken from the deferred queue finds its drain with nothing left to re-inject
  a_release_done :
  assert property (tro_valid_s3 && tro_start_s3 && tro_fromq_s3 |-> tro_draining &&
      tro_left_at == 4'd0);

  // A record handed to the output buffer leaves stage 3 in that cycle, so it
  // is sent once
  a_out_once :
  assert property (tro_valid_s3 && !tro_defer_s3 && !tro_hold_wait && !tro_msg_wait &&
      tro_out_ready |-> tro_advance);

  // A drain starts only at a good END
  a_drain_at_good_end :
  assert property (tro_drain_go || tro_drain_new |-> tro_good_end || tro_flush_fire);
  a_no_drop_seq_event :
  assert property (!evt[7]);

  // One ordering class per segment, and a gap is also counted by its fail
  // mode, its hold, or the hold overflow of a flow that waits for a drain
  a_one_class :
  assert property ($onehot0(evt[3:0]));
  a_gap_fail_mode :
  assert property (evt[3] |-> evt[4] || evt[5] || hold_evt[0] || hold_evt[1]);
  // RST is counted only on flows with state, where a fail mode means a gap
  a_rst_on_flow :
  assert property (evt[6] && (evt[4] || evt[5]) |-> evt[3]);

  // A hold-timeout FLUSH comes back within 8,192 cycles in which the pipeline
  // moves. The scan waits for it, so a longer wait would hold up the timeouts
  // of every other flow.
  logic        flush_out;
  logic [13:0] flush_wait;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_out  <= 1'b0;
      flush_wait <= 14'd0;
    end else if (tro_flush_fire) begin
      flush_out  <= 1'b0;
      flush_wait <= 14'd0;
    end else if (flush_valid && flush_ready) begin
      flush_out  <= 1'b1;
      flush_wait <= 14'd0;
    end else if (flush_out && tro_advance) begin
      flush_wait <= flush_wait + 14'd1;
    end
  end

  a_flush_wait :
  assert property (flush_wait < 14'd8192);

  // Upstream handshake is the driver's, but a record must not vanish
  a_up_hold :
  assert property (up_valid && !up_ready |=> up_valid);

  c_back_to_back :
  cover property (up_fire && up_type == RecEnd ##1 up_fire && up_type == RecStart);

endmodule

bind mw_tro mw_tro_chk #(
    .SLOT_W(SLOT_W),
    .HOLD  (HOLD)
) u_mw_tro_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .up_valid         (up_valid),
    .up_ready         (up_ready),
    .up_type          (up_type),
    .dn_valid         (dn_valid),
    .dn_ready         (dn_ready),
    .dn_type          (dn_type),
    .dn_slot          (dn_slot),
    .dn_flow          (dn_flow),
    .dn_tag           (dn_tag),
    .dn_data          (dn_data),
    .mem_rd_valid     (mem_rd_valid),
    .mem_wr_valid     (mem_wr_valid),
    .mem_wdat_valid   (mem_wdat_valid),
    .pbf_req_valid    (pbf_req_valid),
    .free_valid       (free_valid),
    .rij_valid        (rij_valid),
    .drain_valid      (drain_valid),
    .flush_valid      (flush_valid),
    .flush_ready      (flush_ready),
    .init_done        (init_done),
    .evt              (evt),
    .hold_evt         (hold_evt[1:0]),
    .mem_wr_ready     (mem_wr_ready),
    .mem_wr_addr      (mem_wr_addr),
    .mem_rd_ready     (mem_rd_ready),
    .mem_rd_addr      (mem_rd_addr),
    .mem_rd_len       (mem_rd_len),
    .pbf_req_ready    (pbf_req_ready),
    .free_ready       (free_ready),
    .rij_ready        (rij_ready),
    .rij_data         (rij_data),
    .rij_last         (rij_last),
    .drain_kind       (drain_kind),
    .tro_wr_en        (tro_wr_en),
    .tro_wr_slot      (tro_wr_slot),
    .tro_fire_s3      (tro_fire_s3),
    .tro_end_s3       (tro_end_s3),
    .tro_pend_valid   (tro_pend_valid),
    .tro_pend_slot    (tro_pend_slot),
    .tro_wr_data      (tro_wr_data),
    .tro_drain_new    (tro_drain_new),
    .tro_drain_go     (tro_drain_go),
    .tro_good_end     (tro_good_end),
    .tro_pend_drain   (tro_pend_drain),
    .tro_order        (tro_order),
    .tro_order_cnt    (tro_order_cnt),
    .tro_pend_dist0   (tro_rank_dist_all[16:0]),
    .tro_pend_dist1   (tro_rank_dist_all[33:17]),
    .tro_pend_dist2   (tro_rank_dist_all[50:34]),
    .tro_pend_dist3   (tro_rank_dist_all[67:51]),
    .tro_rij_room     (tro_rij_room),
    .tro_dr_free_found(tro_dr_free_found),
    .tro_end_dr_hit   (tro_end_dr_hit),
    .tro_defer_s3     (tro_defer_s3),
    .tro_defer_room   (tro_defer_room),
    .tro_valid_s3     (tro_valid_s3),
    .tro_start_s3     (tro_start_s3),
    .tro_fromq_s3     (tro_fromq_s3),
    .tro_draining     (tro_draining),
    .tro_left_at      (tro_left_at),
    .tro_flush_fire   (tro_flush_fire),
    .tro_hold_wait    (tro_hold_wait),
    .tro_out_ready    (tro_out_ready),
    .tro_advance      (tro_advance),
    .tro_msg_wait     (tro_msg_wait),
    .tro_slice_s3     (tro_slice_s3),
    .tro_has_slot     (tro_has_slot),
    .tro_dec_act      (tro_act),
    .tro_dec_stream   (tro_stream_off[15:0]),
    .tro_dec_scan_len (tro_scan_len),
    .tro_dec_overflow (tro_hold_events[1]),
    .tro_pend_hold    (tro_pend_hold),
    .tro_pend_pos     (tro_pend_pos),
    .tro_flush_stale  (tro_flush_stale),
    .tro_stale_wait   (tro_stale_wait)
);

// Re-injection: read data is expected, a frame starts only once its header beats and
// write-error flag are known good, and its last beat waits for the rest of its errors
module mw_tro_rij_chk #(
    parameter int LEN_W = 14
) (
    input logic             clk,
    input logic             rst_n,
    input logic             mem_rdat_valid,
    input logic             arrive_valid,
    input logic             rj_push,
    input logic             arrive_room,
    input logic             ar_first,
    input logic             judge_room,
    input logic             ar_head_last,
    input logic             hdr_room,
    input logic             ar_last,
    input logic             late_room,
    input logic             ar_known,
    input logic             done_room,
    input logic             rij_valid,
    input logic             rij_ready,
    input logic             rij_last,
    input logic             rij_lost,
    input logic             rij_kept,
    input logic [      7:0] rij_epoch,
    input logic             out_last,
    input logic [LEN_W-1:0] out_rest,
    input logic [LEN_W-1:0] out_sent,
    input logic [      8:0] beat_count,
    input logic             frame_valid,
    input logic             done_valid,
    input logic             done_lost,
    input logic             hdr_valid,
    input logic             hdr_lost,
    input logic             late_valid
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic [LEN_W-1:0] rest_up;
  logic [LEN_W-1:0] head_need;
  assign rest_up   = out_rest + LEN_W'(63);
  assign head_need = ((rest_up >> 6) < LEN_W'(4)) ? (rest_up >> 6) : LEN_W'(4);

  a_rdat_expected :
  assert property (mem_rdat_valid |-> arrive_valid);
  a_arrive_room :
  assert property (rj_push |-> arrive_room);
  a_judge_room :
  assert property (ar_first |-> judge_room);
  a_hdr_room :
  assert property (ar_head_last |-> hdr_room);
  a_late_room :
  assert property (ar_last |-> late_room);
  a_done_room :
  assert property (ar_known |-> done_room);
  // Nothing of a frame with a bad flag or header beat goes out
  a_rij_known :
  assert property (rij_valid |-> frame_valid && done_valid && hdr_valid && !done_lost && !hdr_lost);
  // The header beats are in before the first beat leaves
  a_rij_header_in :
  assert property (rij_valid && out_sent == '0 |-> LEN_W'(beat_count) >= head_need);
  // The last beat leaves with every error of its frame known
  a_rij_last_known :
  assert property (rij_valid && out_last |-> late_valid);
  a_rij_lost_last :
  assert property (rij_valid && rij_lost |-> rij_last);
  a_rij_lost_hold :
  assert property (rij_valid && !rij_ready |=> $stable(rij_lost));
  // The kept mark and stamp hold over the frame
  logic [8:0] kept_word;
  assign kept_word = {rij_kept, rij_epoch};
  a_rij_kept_hold :
  assert property (rij_valid && !rij_ready |=> rij_valid && $stable(kept_word));
  a_rij_kept_frame :
  assert property (rij_valid && rij_ready && !out_last |=> !rij_valid || $stable(kept_word));

endmodule

bind mw_tro_rij mw_tro_rij_chk #(
    .LEN_W(LEN_W)
) u_mw_tro_rij_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .mem_rdat_valid(mem_rdat_valid),
    .arrive_valid  (arrive_valid),
    .rj_push       (rj_push),
    .arrive_room   (arrive_room),
    .ar_first      (ar_first),
    .judge_room    (judge_room),
    .ar_head_last  (ar_head_last),
    .hdr_room      (hdr_room),
    .ar_last       (ar_last),
    .late_room     (late_room),
    .ar_known      (ar_known),
    .done_room     (done_room),
    .rij_valid     (rij_valid),
    .rij_ready     (rij_ready),
    .rij_last      (rij_last),
    .rij_lost      (rij_lost),
    .rij_kept      (rij_kept),
    .rij_epoch     (rij_epoch),
    .out_last      (out_last),
    .out_rest      (out_rest),
    .out_sent      (out_sent),
    .beat_count    (beat_count),
    .frame_valid   (frame_valid),
    .done_valid    (done_valid),
    .done_lost     (done_lost),
    .hdr_valid     (hdr_valid),
    .hdr_lost      (hdr_lost),
    .late_valid    (late_valid)
);

// Hold move: every B response answers a burst that waits for one
module mw_tro_move_chk (
    input logic clk,
    input logic rst_n,
    input logic mem_b_valid,
    input logic b_head_valid
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Responses in request order, one per burst
  a_b_expected :
  assert property (mem_b_valid |-> b_head_valid);

endmodule

bind mw_tro_move mw_tro_move_chk u_mw_tro_move_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .mem_b_valid (mem_b_valid),
    .b_head_valid(mv_b_head_valid)
);

// A frame's write-error flag is read only after the last B response of its move has written it
module mw_tro_flag_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        move_start,
    input logic [15:0] move_slot,
    input logic        flag_write,
    input logic [15:0] flag_slot,
    input logic        flag_read,
    input logic [15:0] read_slot
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic unwritten[65536];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < 65536; k++) unwritten[k] <= 1'b0;
    end else begin
      if (move_start) unwritten[move_slot] <= 1'b1;
      if (flag_write) unwritten[flag_slot] <= 1'b0;
    end
  end

  // The move of every frame writes its flag before the outcome reads it
  a_flag_written :
  assert property (flag_read |-> !unwritten[read_slot]);

endmodule

bind mw_tro mw_tro_flag_chk u_mw_tro_flag_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .move_start(u_move.head_take),
    .move_slot (u_move.head_slot),
    .flag_write(mem_b_valid && u_move.mv_b_last),
    .flag_slot (u_move.mv_b_slot),
    .flag_read (u_rij.err_rd_en),
    .read_slot (u_rij.err_rd_slot)
);
