// TCP ordering: per-flow sequence tracking and the scan range of each segment
//
// We read the flow's TCP slice at START, compare the segment with the next
// sequence number and write the decision and the scan range into the START
// record. The new slice waits in a register for the packet's END and is
// written back only when the frame is good, so a bad frame leaves no trace.
// With HOLD set, a segment beyond the next sequence number is held instead:
// its frame moves to a DRAM held slot, and when the gap closes all held
// frames of the flow are re-injected in sequence order while later packets
// of the flow wait in a deferred queue. Without HOLD the gap takes the fail
// mode at once.
module mw_tro (
    clk,
    rst_n,
    up_valid,
    up_ready,
    up_type,
    up_slot,
    up_flow,
    up_tag,
    up_data,
    dn_valid,
    dn_ready,
    dn_type,
    dn_slot,
    dn_flow,
    dn_tag,
    dn_data,
    mem_rd_valid,
    mem_rd_ready,
    mem_rd_addr,
    mem_rd_len,
    mem_rd_tag,
    mem_rdat_valid,
    mem_rdat_data,
    mem_rdat_tag,
    mem_rdat_last,
    mem_rdat_err,
    mem_rdat_free,
    mem_wr_valid,
    mem_wr_ready,
    mem_wr_addr,
    mem_wr_len,
    mem_wr_tag,
    mem_wdat_valid,
    mem_wdat_ready,
    mem_wdat_data,
    mem_wdat_last,
    mem_b_valid,
    mem_b_tag,
    mem_b_err,
    pbf_req_valid,
    pbf_req_ready,
    pbf_req_cell,
    pbf_rsp_valid,
    pbf_rsp_data,
    pbf_rsp_next,
    free_valid,
    free_ready,
    free_head,
    free_cells,
    rij_valid,
    rij_ready,
    rij_data,
    rij_keep,
    rij_last,
    rij_lost,
    rij_kept,
    rij_epoch,
    drain_valid,
    drain_kind,
    drain_slot,
    drain_flow,
    drain_freed,
    flush_valid,
    flush_ready,
    flush_flow,
    flush_kind,
    held_base,
    fail_mode,
    hold_timeout,
    tick,
    held_done,
    held_sent_valid,
    held_sent_epoch,
    held_lost_valid,
    held_lost_epoch,
    init_done,
    evt,
    hold_evt
);
  parameter integer SLOTS = 8192;
  parameter integer HOLD = 1;
  parameter integer HELD_FLOWS = 16384;
  parameter integer DRAINS = 4;
  // Each drain defers the packets that pass mw_flw's lookup before its mark
  // does, at most 7, so the queue keeps 8 packets a drain
  parameter integer DEFER_RECORDS = 16 * DRAINS;

  `include "mw_stream.vh"
  `include "mw_ctx.vh"
  `include "mw_mem_if.vh"
  `include "mw_tro_defs.vh"

  localparam integer SLOT_W = $clog2(SLOTS);
  localparam integer DEFER_ADDR_W = $clog2(DEFER_RECORDS);
  localparam integer TRO_DR_W = (DRAINS > 1) ? $clog2(DRAINS) : 1;

  input wire clk;
  input wire rst_n;

  // Records from mw_flw
  input wire up_valid;
  output wire up_ready;
  input wire [REC_TYPE_W-1:0] up_type;
  input wire [REC_SLOT_W-1:0] up_slot;
  input wire [REC_FLOW_W-1:0] up_flow;
  input wire [REC_TAG_W-1:0] up_tag;
  input wire [REC_DATA_W-1:0] up_data;

  // Records to mw_anc
  output wire dn_valid;
  input wire dn_ready;
  output wire [REC_TYPE_W-1:0] dn_type;
  output wire [REC_SLOT_W-1:0] dn_slot;
  output wire [REC_FLOW_W-1:0] dn_flow;
  output wire [REC_TAG_W-1:0] dn_tag;
  output wire [REC_DATA_W-1:0] dn_data;

  // DRAM client
  output wire mem_rd_valid;
  input wire mem_rd_ready;
  output wire [DRAM_ADDR_W-1:0] mem_rd_addr;
  output wire [MEM_LEN_W-1:0] mem_rd_len;
  output wire [MEM_TAG_W-1:0] mem_rd_tag;
  input wire mem_rdat_valid;
  input wire [DRAM_DATA_W-1:0] mem_rdat_data;
  input wire [MEM_TAG_W-1:0] mem_rdat_tag;
  input wire mem_rdat_last;
  input wire mem_rdat_err;
  output wire mem_rdat_free;
  output wire mem_wr_valid;
  input wire mem_wr_ready;
  output wire [DRAM_ADDR_W-1:0] mem_wr_addr;
  output wire [MEM_LEN_W-1:0] mem_wr_len;
  output wire [MEM_TAG_W-1:0] mem_wr_tag;
  output wire mem_wdat_valid;
  input wire mem_wdat_ready;
  output wire [DRAM_DATA_W-1:0] mem_wdat_data;
  output wire mem_wdat_last;
  input wire mem_b_valid;
  input wire [MEM_TAG_W-1:0] mem_b_tag;
  input wire mem_b_err;

  // Hold-move reads of the packet buffer
  output wire pbf_req_valid;
  input wire pbf_req_ready;
  output wire [HANDLE_W-1:0] pbf_req_cell;
  input wire pbf_rsp_valid;
  input wire [PBF_CELL_W-1:0] pbf_rsp_data;
  input wire [HANDLE_W-1:0] pbf_rsp_next;

  // Frees of moved frames
  output wire free_valid;
  input wire free_ready;
  output wire [HANDLE_W-1:0] free_head;
  output wire [CELLS_W-1:0] free_cells;

  // Re-injected frames to mw_prs
  output wire rij_valid;
  input wire rij_ready;
  output wire [511:0] rij_data;
  output wire [63:0] rij_keep;
  output wire rij_last;
  output wire rij_lost;
  output wire rij_kept;
  output wire [EPOCH_W-1:0] rij_epoch;

  // Draining flows and flushes to mw_flw
  output wire drain_valid;
  output wire [DRAIN_KIND_W-1:0] drain_kind;
  output wire [REC_SLOT_W-1:0] drain_slot;
  output wire [REC_FLOW_W-1:0] drain_flow;
  input wire [1:0] drain_freed;
  output wire flush_valid;
  input wire flush_ready;
  output wire [REC_FLOW_W-1:0] flush_flow;
  output wire [FL_KIND_W-1:0] flush_kind;

  // Configuration
  input wire [DRAM_ADDR_W-1:0] held_base;
  input wire [15:0] fail_mode;
  input wire [15:0] hold_timeout;
  input wire [15:0] tick;

  // Held ENDs decided by mw_vdt, and the flight counts of kept jobs
  input wire held_done;
  output reg held_sent_valid;
  output reg [EPOCH_W-1:0] held_sent_epoch;
  output reg held_lost_valid;
  output reg [EPOCH_W-1:0] held_lost_epoch;

  output wire init_done;
  output wire [7:0] evt;
  output wire [8:0] hold_evt;

  /* verilator lint_off UNUSEDSIGNAL */
  wire tro_unused = &{1'b0, mem_rdat_tag, mem_b_tag};
  /* verilator lint_on UNUSEDSIGNAL */

  wire tro_hold_on = (HOLD != 0);

  // Every stage moves together when the output skid buffer has room
  wire tro_out_ready;
  wire tro_defer_room;
  wire tro_defer_s3;
  wire tro_hold_wait;
  wire tro_msg_wait;
  wire tro_advance = tro_out_ready && (tro_defer_room || !tro_defer_s3) && !tro_hold_wait &&
      !tro_msg_wait;

  // Pipeline
  wire tro_q_valid;
  wire [REC_W-1:0] tro_q_record;
  wire tro_q_pop;
  wire tro_release;
  wire tro_wr_en;
  wire [SLOT_W-1:0] tro_wr_slot;
  wire [SLICE_W-1:0] tro_wr_data;
  wire tro_fwd_s2;
  wire [5*SLICE_W-1:0] tro_fwd_slices;
  wire [5:0] tro_fwd_pick;
  wire [SLOT_W-1:0] tro_index_s2;
  wire tro_running;
  wire tro_q_in_flight;
  wire tro_valid_s3;
  wire [REC_TYPE_W-1:0] tro_type_s3;
  wire [REC_SLOT_W-1:0] tro_slot_s3;
  wire [REC_FLOW_W-1:0] tro_flow_s3;
  wire [REC_TAG_W-1:0] tro_tag_s3;
  wire [REC_DATA_W-1:0] tro_data_s3;
  wire [SLICE_W-1:0] tro_slice_s3;
  wire tro_init_s3;
  wire [SEQ_W-1:0] tro_first_s3;
  wire [SEQ_W-1:0] tro_start_diff_s3;
  wire [15:0] tro_end_diff_s3;
  wire [SEQ_W-1:0] tro_first_off_s3;
  wire [SEQ_W-1:0] tro_next_off_s3;
  wire [SEQ_W-1:0] tro_new_next_s3;
  wire [LEN_W-1:0] tro_new_bytes_s3;
  wire tro_in_order_s3;
  wire tro_end_after_s3;
  wire tro_window_s3;
  wire [LEN_W-1:0] tro_trim_s3;
  wire tro_fromq_s3;
  wire [LEN_W-1:0] tro_cap;
  wire [LEN_W-1:0] tro_lead;
  wire tro_cut;
  wire tro_covered;
  wire tro_held_overlap;
  wire tro_reached;
  wire tro_reached_zero;
  wire tro_dup;
  wire [LEN_W-1:0] tro_skip;
  wire tro_hold_block;
  wire tro_pos_found;
  wire [1:0] tro_pos;
  wire [63:0] tro_e_dist;
  wire [15:0] tro_nearest;

  assign init_done = tro_running;

  mw_tro_pipe #(
      .SLOTS(SLOTS),
      .HOLD (HOLD)
  ) u_pipe (
      .clk(clk),
      .rst_n(rst_n),
      .up_valid(up_valid),
      .up_ready(up_ready),
      .up_type(up_type),
      .up_slot(up_slot),
      .up_flow(up_flow),
      .up_tag(up_tag),
      .up_data(up_data),
      .tro_q_valid(tro_q_valid),
      .tro_q_record(tro_q_record),
      .tro_q_pop(tro_q_pop),
      .tro_release(tro_release),
      .tro_advance(tro_advance),
      .tro_wr_en(tro_wr_en),
      .tro_wr_slot(tro_wr_slot),
      .tro_wr_data(tro_wr_data),
      .tro_fwd_s2(tro_fwd_s2),
      .tro_fwd_slices(tro_fwd_slices),
      .tro_fwd_pick(tro_fwd_pick),
      .tro_index_s2(tro_index_s2),
      .tro_running(tro_running),
      .tro_q_in_flight(tro_q_in_flight),
      .tro_valid_s3(tro_valid_s3),
      .tro_type_s3(tro_type_s3),
      .tro_slot_s3(tro_slot_s3),
      .tro_flow_s3(tro_flow_s3),
      .tro_tag_s3(tro_tag_s3),
      .tro_data_s3(tro_data_s3),
      .tro_slice_s3(tro_slice_s3),
      .tro_init_s3(tro_init_s3),
      .tro_first_s3(tro_first_s3),
      .tro_start_diff_s3(tro_start_diff_s3),
      .tro_end_diff_s3(tro_end_diff_s3),
      .tro_first_off_s3(tro_first_off_s3),
      .tro_next_off_s3(tro_next_off_s3),
      .tro_new_next_s3(tro_new_next_s3),
      .tro_new_bytes_s3(tro_new_bytes_s3),
      .tro_in_order_s3(tro_in_order_s3),
      .tro_end_after_s3(tro_end_after_s3),
      .tro_window_s3(tro_window_s3),
      .tro_trim_s3(tro_trim_s3),
      .tro_fromq_s3(tro_fromq_s3),
      .tro_cap(tro_cap),
      .tro_lead(tro_lead),
      .tro_cut(tro_cut),
      .tro_covered(tro_covered),
      .tro_held_overlap(tro_held_overlap),
      .tro_reached(tro_reached),
      .tro_reached_zero(tro_reached_zero),
      .tro_dup(tro_dup),
      .tro_skip(tro_skip),
      .tro_hold_block(tro_hold_block),
      .tro_pos_found(tro_pos_found),
      .tro_pos(tro_pos),
      .tro_e_dist(tro_e_dist),
      .tro_nearest(tro_nearest)
  );

  // Stage 3 record
  wire tro_fire_s3 = tro_valid_s3 && tro_advance;
  wire tro_start_s3 = (tro_type_s3 == REC_START);
  wire tro_end_s3 = (tro_type_s3 == REC_END);
  wire tro_fill_s3 = (tro_type_s3 == REC_FILL);
  wire tro_evict_s3 = (tro_type_s3 == REC_EVICT);
  wire tro_flush_s3 = (tro_type_s3 == REC_FLUSH);
  wire [SLOT_W-1:0] tro_index_s3 = tro_slot_s3[SLOT_W-1:0];
  wire [ST_FLW_STAT_W-1:0] tro_flw_stat = tro_data_s3[ST_FLW_STAT_LSB+:ST_FLW_STAT_W];
  wire tro_good_s3 = (tro_data_s3[EN_STATUS_LSB+:EN_STATUS_W] == FSTAT_GOOD);

  // Decision. A split resend or tail hold is held only when its drain can
  // start at its END. Nothing but that END or a FLUSH takes a drain entry or
  // a job, and neither comes between a START and its END, so the room seen
  // here still holds there.
  wire tro_rij_room;
  wire tro_dr_free_found;
  wire tro_draining;
  wire tro_drain_room = tro_rij_room && (tro_draining || tro_dr_free_found);
  wire tro_alloc_valid;
  wire [HELD_IDX_W-1:0] tro_alloc_index;
  wire tro_alloc_fresh;
  wire tro_move_room;
  wire tro_dr_skip;
  wire tro_dr_timeout;
  wire tro_dr_open;
  wire [ST_TRO_ACT_W-1:0] tro_act;
  wire [ST_TRO_REASON_W-1:0] tro_reason;
  wire tro_disc;
  wire tro_anom;
  wire [LEN_W-1:0] tro_scan_off;
  wire [LEN_W-1:0] tro_scan_len;
  wire [SEQ_W-1:0] tro_stream_off;
  wire tro_commit;
  wire tro_hold;
  wire tro_hold_ask;
  wire tro_split;
  wire [6:0] tro_events;
  wire [HEV_W-1:0] tro_hold_events;
  wire [SLICE_W-1:0] tro_kept_slice;
  wire [HELD_ALL_W-1:0] tro_owe_held;
  wire [63:0] tro_new_dist_all;
  wire tro_epoch_chg;
  wire tro_want_drain;
  wire tro_owed_only;
  wire tro_defer_start;
  wire tro_has_slot;
  wire tro_reinj;
  wire [GROUP_W-1:0] tro_group;
  wire tro_held_valid;
  wire [HELD_IDX_W-1:0] tro_held_idx;

  mw_tro_decide #(
      .HOLD(HOLD)
  ) u_decide (
      .tro_type_s3(tro_type_s3),
      .tro_data_s3(tro_data_s3),
      .tro_slice_s3(tro_slice_s3),
      .tro_init_s3(tro_init_s3),
      .tro_first_s3(tro_first_s3),
      .tro_start_diff_s3(tro_start_diff_s3),
      .tro_end_diff_s3(tro_end_diff_s3),
      .tro_first_off_s3(tro_first_off_s3),
      .tro_next_off_s3(tro_next_off_s3),
      .tro_new_next_s3(tro_new_next_s3),
      .tro_new_bytes_s3(tro_new_bytes_s3),
      .tro_in_order_s3(tro_in_order_s3),
      .tro_end_after_s3(tro_end_after_s3),
      .tro_window_s3(tro_window_s3),
      .tro_trim_s3(tro_trim_s3),
      .tro_fromq_s3(tro_fromq_s3),
      .tro_cap(tro_cap),
      .tro_lead(tro_lead),
      .tro_cut(tro_cut),
      .tro_covered(tro_covered),
      .tro_held_overlap(tro_held_overlap),
      .tro_reached(tro_reached),
      .tro_reached_zero(tro_reached_zero),
      .tro_dup(tro_dup),
      .tro_skip(tro_skip),
      .tro_hold_block(tro_hold_block),
      .tro_pos_found(tro_pos_found),
      .tro_pos(tro_pos),
      .tro_e_dist(tro_e_dist),
      .fail_mode(fail_mode),
      .tick(tick),
      .tro_alloc_valid(tro_alloc_valid),
      .tro_alloc_index(tro_alloc_index),
      .tro_draining(tro_draining),
      .tro_dr_skip(tro_dr_skip),
      .tro_dr_timeout(tro_dr_timeout),
      .tro_dr_open(tro_dr_open),
      .tro_drain_room(tro_drain_room),
      .tro_act(tro_act),
      .tro_reason(tro_reason),
      .tro_disc(tro_disc),
      .tro_anom(tro_anom),
      .tro_scan_off(tro_scan_off),
      .tro_scan_len(tro_scan_len),
      .tro_stream_off(tro_stream_off),
      .tro_commit(tro_commit),
      .tro_hold(tro_hold),
      .tro_hold_ask(tro_hold_ask),
      .tro_split(tro_split),
      .tro_events(tro_events),
      .tro_hold_events(tro_hold_events),
      .tro_kept_slice(tro_kept_slice),
      .tro_owe_held(tro_owe_held),
      .tro_new_dist_all(tro_new_dist_all),
      .tro_epoch_chg(tro_epoch_chg),
      .tro_want_drain(tro_want_drain),
      .tro_owed_only(tro_owed_only),
      .tro_defer_start(tro_defer_start),
      .tro_has_slot(tro_has_slot),
      .tro_reinj(tro_reinj),
      .tro_group(tro_group),
      .tro_held_valid(tro_held_valid),
      .tro_held_idx(tro_held_idx)
  );

  // Pending change, drain order and the slice an END writes
  wire tro_pend_valid;
  wire [SLOT_W-1:0] tro_pend_slot;
  wire [REC_FLOW_W-1:0] tro_pend_flow;
  wire [GROUP_W-1:0] tro_pend_group;
  wire [HELD_IDX_W-1:0] tro_pend_idx;
  wire [6:0] tro_pend_events;
  wire [HEV_W-1:0] tro_pend_hold_events;
  wire tro_pend_hold;
  wire tro_pend_alloc;
  wire tro_pend_fresh;
  wire [1:0] tro_pend_pos;
  wire tro_pend_drain;
  wire tro_pend_reinj;
  wire tro_pend_pass;
  wire [7:0] tro_order;
  wire [2:0] tro_order_cnt;
  wire [2:0] tro_rank_live;
  wire [SLICE_W-1:0] tro_commit_slice;
  wire [SLICE_W-1:0] tro_commit_keep;
  wire [SLICE_W-1:0] tro_commit_part;
  wire [SLICE_W-1:0] tro_commit_clear;
  wire tro_end_fire;
  wire tro_good_end;
  wire tro_end_writes;
  wire tro_commit_drain;
  wire tro_partial;
  wire [67:0] tro_rank_dist_all;

  mw_tro_pend #(
      .SLOTS(SLOTS),
      .HOLD (HOLD)
  ) u_pend (
      .clk(clk),
      .rst_n(rst_n),
      .tro_valid_s3(tro_valid_s3),
      .tro_fire_s3(tro_fire_s3),
      .tro_type_s3(tro_type_s3),
      .tro_index_s3(tro_index_s3),
      .tro_flow_s3(tro_flow_s3),
      .tro_good_s3(tro_good_s3),
      .tro_slice_s3(tro_slice_s3),
      .tro_fromq_s3(tro_fromq_s3),
      .tro_pos(tro_pos),
      .tro_e_dist(tro_e_dist),
      .tro_has_slot(tro_has_slot),
      .tro_defer_start(tro_defer_start),
      .tro_events(tro_events),
      .tro_hold_events(tro_hold_events),
      .tro_hold(tro_hold),
      .tro_held_valid(tro_held_valid),
      .tro_alloc_fresh(tro_alloc_fresh),
      .tro_want_drain(tro_want_drain),
      .tro_owed_only(tro_owed_only),
      .tro_reinj(tro_reinj),
      .tro_group(tro_group),
      .tro_kept_slice(tro_kept_slice),
      .tro_owe_held(tro_owe_held),
      .tro_new_dist_all(tro_new_dist_all),
      .tro_rij_room(tro_rij_room),
      .tro_draining(tro_draining),
      .tro_dr_free_found(tro_dr_free_found),
      .tro_pend_valid(tro_pend_valid),
      .tro_pend_slot(tro_pend_slot),
      .tro_pend_flow(tro_pend_flow),
      .tro_pend_group(tro_pend_group),
      .tro_pend_idx(tro_pend_idx),
      .tro_pend_events(tro_pend_events),
      .tro_pend_hold_events(tro_pend_hold_events),
      .tro_pend_hold(tro_pend_hold),
      .tro_pend_alloc(tro_pend_alloc),
      .tro_pend_fresh(tro_pend_fresh),
      .tro_pend_pos(tro_pend_pos),
      .tro_pend_drain(tro_pend_drain),
      .tro_pend_reinj(tro_pend_reinj),
      .tro_pend_pass(tro_pend_pass),
      .tro_order(tro_order),
      .tro_order_cnt(tro_order_cnt),
      .tro_rank_live(tro_rank_live),
      .tro_commit_slice(tro_commit_slice),
      .tro_commit_keep(tro_commit_keep),
      .tro_commit_part(tro_commit_part),
      .tro_commit_clear(tro_commit_clear),
      .tro_end_fire(tro_end_fire),
      .tro_good_end(tro_good_end),
      .tro_end_writes(tro_end_writes),
      .tro_commit_drain(tro_commit_drain),
      .tro_partial(tro_partial),
      .tro_rank_dist_all(tro_rank_dist_all)
  );

  // Draining slots. An END is matched by its packet's slot.
  wire [SLOT_W-1:0] tro_dr_key = tro_end_s3 ? tro_pend_slot : tro_index_s3;
  wire [REC_SLOT_W-1:0] tro_q_rec_slot = tro_q_record[REC_W-REC_TYPE_W-1-:REC_SLOT_W];
  wire [3:0] tro_left_at;
  wire [TRO_DR_W-1:0] tro_drain_at;
  wire tro_lost_valid;
  wire [TRO_DR_W-1:0] tro_lost_entry;
  wire tro_lost_kept;
  wire [EPOCH_W-1:0] tro_lost_epoch;
  wire tro_drain_go;
  wire tro_drain_new;
  wire tro_drain_end;
  wire tro_end_dr_hit = tro_draining;

  // Hold timeout: a FLUSH record answering the outstanding flush request. Fail
  // open skips next to the nearest held entry and drains. Fail closed leaves
  // next and drains too. The frames are never held again as they come back, so
  // under fail closed each one still beyond next is dropped, counted at its
  // decision, and gets its verdict in mw_vdt. Both free the held-flow index.

  wire tro_scan_pend_valid;
  wire [REC_FLOW_W-1:0] tro_scan_pend_flow;
  wire [GROUP_W-1:0] tro_scan_pend_group;
  wire [HELD_IDX_W-1:0] tro_scan_pend_index;
  wire tro_scan_pend_owned;
  wire tro_scan_pend_none;
  wire tro_flush_hit = tro_hold_on && tro_flush_s3 && tro_scan_pend_valid &&
      (tro_data_s3[FL_KIND_LSB+:FL_KIND_W] == FLUSH_HOLD_TIMEOUT) &&
      (tro_flow_s3 == tro_scan_pend_flow);
  wire tro_flush_fire = tro_fire_s3 && tro_flush_hit;

  // The one request in service names the held-flow index, so the answer needs
  // no field of its own. A flow that holds nothing or holds under another
  // index leaves the table entry stale, and so does a second FLW_NONE in a row,
  // because mw_flw also answers FLW_NONE for a DRAM error. When nothing rewrote
  // the entry since the scan read it, the FLUSH clears it and returns the
  // index, and no fail mode is taken. A first FLW_NONE only marks the entry.
  wire tro_flush_gone = (tro_flw_stat != FLW_HIT);
  wire tro_flush_found = !tro_flush_gone && tro_held_valid && (tro_held_idx == tro_scan_pend_index);
  wire tro_flush_mark = tro_flush_fire && tro_scan_pend_owned && tro_flush_gone &&
      !tro_scan_pend_none;
  wire tro_flush_stale = tro_flush_fire && tro_scan_pend_owned && !tro_flush_found &&
      !tro_flush_mark;

  // The fail mode needs a drain entry. Without one the FLUSH changes nothing,
  // and the scan asks again on its next pass. A flow whose held entries are
  // all owed has nothing waiting beyond next, so its FLUSH only starts the
  // owed drain. Under fail open, an entry at next (cut, or reached while every
  // drain entry was taken) leaves no gap to skip, so that FLUSH starts a plain
  // drain too and the stream stays contiguous. A FLUSH of a slot whose drain
  // still runs also changes nothing. That drain's frames still to come lie
  // beyond a frame it held again, so a skip of next to that frame would let
  // them pass it, and it would come back behind next unscanned.
  wire tro_flush_room = tro_rij_room && !tro_draining && tro_dr_free_found;
  wire tro_flush_held = tro_flush_fire && tro_scan_pend_owned && tro_flush_found && tro_flush_room;
  wire tro_flush_closed = fail_mode[tro_scan_pend_group];
  wire [2:0] tro_live_cnt = tro_rank_live;
  wire tro_flush_at_next = !tro_flush_closed && (tro_nearest == 16'd0);
  wire tro_flush_timeout = tro_flush_held && (tro_live_cnt != 3'd0) && !tro_flush_at_next;
  wire tro_flush_drain = tro_flush_timeout && !tro_flush_closed;
  reg [SLICE_W-1:0] tro_flush_slice;

  always @* begin
    tro_flush_slice = tro_slice_s3;
    tro_flush_slice[TCP_W+:HELD_ALL_W] = {HELD_ALL_W{1'b0}};
    if (!tro_flush_closed && (tro_live_cnt != 3'd0)) begin
      tro_flush_slice[SL_NEXT+:SEQ_W] = tro_slice_s3[SL_NEXT+:SEQ_W] +
          {{(SEQ_W - 16) {1'b0}}, tro_nearest};
    end
  end

  // Moves, allocation and drain jobs at a good END
  wire tro_move_push = tro_good_end && tro_pend_hold;

  // A hold waits at its START while the move queue is full. Moves need only
  // mw_pbf and mw_mem, so the wait always ends. A frame over held entries
  // waits whether or not its drain can start, to keep the drain room off
  // the stall.
  assign tro_hold_wait = tro_valid_s3 && tro_start_s3 && tro_hold_ask && !tro_move_room;

  // An END or FLUSH waits while the channel still sends the last END's second message
  wire tro_msg_busy;
  assign tro_msg_wait = tro_msg_busy && tro_valid_s3 && (tro_end_s3 || tro_flush_s3);
  reg  [15:0] tro_moves_pushed;
  wire [15:0] tro_moved;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tro_moves_pushed <= 16'd0;
    end else if (tro_move_push) begin
      tro_moves_pushed <= tro_moves_pushed + 16'd1;
    end
  end

  // mw_anc reads the cells of a split resend's pass 1 after its END has left
  // us, so that move frees them only once mw_vdt has decided the END. Held
  // ENDs reach mw_vdt in our order, so a count of them tells.
  reg tro_pend_split;
  reg [15:0] tro_held_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tro_pend_split <= 1'b0;
      tro_held_seen  <= 16'd0;
    end else begin
      if (tro_fire_s3 && tro_start_s3) begin
        tro_pend_split <= tro_split && !tro_defer_start;
      end
      if (held_done) begin
        tro_held_seen <= tro_held_seen + 16'd1;
      end
    end
  end

  // Copy of a split frame. The split END puts the frame last in the job it
  // starts or extends, and the drain entry keeps the frame's sequence number
  // and payload length. We mark the re-injected START of that slot with the
  // same pair rather than count frames, because a frame read with a DRAM
  // error can come back as another flow and would shift the count.
  localparam integer TRO_KEY_W = SEQ_W + ST_PAY_LEN_W;
  wire [TRO_KEY_W-1:0] tro_key_s3 = {
    tro_data_s3[ST_TCP_SEQ_LSB+:SEQ_W], tro_data_s3[ST_PAY_LEN_LSB+:ST_PAY_LEN_W]
  };
  wire tro_dr_copy;
  wire tro_copy = tro_hold_on && tro_start_s3 && tro_reinj && tro_has_slot && tro_dr_copy;
  reg [TRO_KEY_W-1:0] tro_pend_key;
  reg [EPOCH_W-1:0] tro_pend_epoch;

  // A re-injected frame that is scanned ends the skip of its drain at its
  // good END, so a frame lost at mw_prs leaves the skip to the next one
  reg tro_pend_copy;
  reg tro_pend_skip_end;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tro_pend_copy <= 1'b0;
      tro_pend_skip_end <= 1'b0;
    end else if (tro_fire_s3 && tro_start_s3) begin
      tro_pend_copy <= tro_copy;
      tro_pend_skip_end <= tro_reinj && (tro_act == TRO_SCAN);
    end
  end

  always @(posedge clk) begin
    if (tro_fire_s3 && tro_start_s3) begin
      tro_pend_key   <= tro_key_s3;
      tro_pend_epoch <= tro_data_s3[ST_EPOCH_LSB+:EPOCH_W];
    end
  end

  // Deferral counts, drain starts and ends, and the channel to mw_flw. mw_flw
  // counts a FLUSH record with a slot in flight like a START, so it gets its
  // DRAIN_PASS at its decision too, after the mark when it starts a drain.
  wire tro_flush_pass = tro_fire_s3 && tro_flush_s3 && tro_hold_on && (tro_flw_stat == FLW_HIT);
  wire tro_defer_count = tro_fire_s3 && tro_start_s3 && tro_has_slot && tro_draining &&
      tro_hold_on && !tro_reinj;

  mw_tro_drain #(
      .DRAINS(DRAINS),
      .SLOT_W(SLOT_W)
  ) u_drain (
      .clk        (clk),
      .rst_n      (rst_n),
      .key_slot   (tro_dr_key),
      .q_slot     (tro_q_rec_slot[SLOT_W-1:0]),
      .q_in_flight(tro_q_in_flight),
      .stage_valid(tro_valid_s3),
      .stage_msg  (tro_end_s3 || tro_flush_s3),
      .defer_up   (tro_defer_count && !tro_fromq_s3),
      .defer_done (tro_defer_count && tro_fromq_s3),
      .step       (tro_end_fire || tro_flush_fire),
      .end_reinj  (tro_end_fire && tro_pend_reinj),
      .want       ((tro_good_end && tro_pend_drain) || tro_flush_held),
      .skip_set   (tro_flush_drain),
      .skip_clear (tro_good_end && tro_pend_skip_end),
      .timeout_set(tro_flush_timeout),
      .mark_set   (tro_good_end && tro_pend_split && !tro_partial),
      .mark_key   (tro_pend_key),
      .copy_key   (tro_key_s3),
      .copy_done  (tro_end_fire && tro_pend_copy),
      .start_slot (tro_flush_s3 ? tro_index_s3 : tro_pend_slot),
      .start_flow (tro_flush_s3 ? tro_flow_s3 : tro_pend_flow),
      .order_cnt  (tro_order_cnt),
      .rij_room   (tro_rij_room),
      .pass       ((tro_fire_s3 && tro_end_s3 && tro_pend_pass) || tro_flush_pass),
      .pass_slot  ({{(REC_SLOT_W - SLOT_W) {1'b0}}, tro_flush_s3 ? tro_index_s3 : tro_pend_slot}),
      .pass_flow  (tro_flush_s3 ? tro_flow_s3 : tro_pend_flow),
      .mark_free  (drain_freed),
      .lost_valid (tro_lost_valid),
      .lost_entry (tro_lost_entry),
      .lost_kept  (tro_lost_kept),
      .draining   (tro_draining),
      .free_found (tro_dr_free_found),
      .left_at    (tro_left_at),
      .skip       (tro_dr_skip),
      .timeout    (tro_dr_timeout),
      .fail_open  (tro_dr_open),
      .copy       (tro_dr_copy),
      .queue_go   (tro_release),
      .drain_go   (tro_drain_go),
      .drain_new  (tro_drain_new),
      .drain_end  (tro_drain_end),
      .drain_at   (tro_drain_at),
      .msg_busy   (tro_msg_busy),
      .drain_valid(drain_valid),
      .drain_kind (drain_kind),
      .drain_slot (drain_slot),
      .drain_flow (drain_flow)
  );

  // Slot writes: a good END commits, FILL loads, EVICT clears

  // A new flow's FILL has no epoch of ours yet and takes the first packet's from mw_flw
  wire [EPOCH_W-1:0] tro_fill_epoch = tro_data_s3[CX_TRO_EPOCH_VALID_LSB] ?
      tro_data_s3[CX_TRO_EPOCH_LSB+:EPOCH_W] : tro_data_s3[CX_EPOCH_LSB+:EPOCH_W];
  wire [SLICE_W-1:0] tro_fill_slice = {
    tro_data_s3[CX_TRO_EPOCH_VALID_LSB] && tro_data_s3[CX_TRO_STALE_LSB],
    tro_fill_epoch,
    tro_data_s3[OWED_LSB+:OWED_W],
    tro_data_s3[HOLD_LSB+:HOLD_W],
    tro_data_s3[TCP_LSB+:TCP_W]
  };
  wire [SLICE_W-1:0] tro_fwd_data = tro_end_s3 ? tro_commit_slice :
      (tro_fill_s3 ? tro_fill_slice : {SLICE_W{1'b0}});

  // A FLUSH writes its slice one step late, with the empty cycle behind it in
  // stage 3, because the skip of next to the nearest held entry is too slow
  // for the RAM's write data. The record then in stage 2 takes it through the
  // forward.
  reg tro_flush_wr;
  reg [SLOT_W-1:0] tro_flush_wr_slot;
  reg [SLICE_W-1:0] tro_flush_wr_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tro_flush_wr <= 1'b0;
    end else if (tro_flush_held) begin
      tro_flush_wr <= 1'b1;
    end else if (tro_advance) begin
      tro_flush_wr <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (tro_valid_s3 && tro_flush_s3) begin
      tro_flush_wr_slot <= tro_index_s3;
      tro_flush_wr_data <= tro_flush_slice;
    end
  end

  assign tro_wr_en = (tro_flush_wr && tro_advance) || (tro_good_end && tro_pend_valid) ||
      (tro_fire_s3 && (tro_fill_s3 || tro_evict_s3));
  assign tro_wr_slot = tro_flush_wr ? tro_flush_wr_slot : (tro_end_s3 ? tro_pend_slot : tro_index_s3);
  assign tro_wr_data = tro_flush_wr ? tro_flush_wr_data : tro_fwd_data;

  // Forward to stage 2. The select is the write enable without the stall,
  // because stage 2 moves on only when stage 3 fires, and the data come
  // straight from registers.
  wire tro_load_writes = tro_valid_s3 && (tro_fill_s3 || tro_evict_s3);
  assign tro_fwd_s2 = (tro_end_writes && (tro_pend_slot == tro_index_s2)) ||
      (tro_load_writes && (tro_index_s3 == tro_index_s2)) ||
      (tro_flush_wr && (tro_flush_wr_slot == tro_index_s2));

  // The same choice as the write data, one bit per slice, for the compares
  // that stage 2 makes on each of them
  wire tro_fwd_commit = tro_fwd_s2 && !tro_flush_wr && tro_end_s3;
  assign tro_fwd_slices = {
    tro_flush_wr_data, tro_fill_slice, tro_commit_clear, tro_commit_part, tro_commit_keep
  };
  assign tro_fwd_pick = {
    tro_fwd_s2 && !tro_flush_wr && !tro_end_s3 && !tro_fill_s3,
    tro_fwd_s2 && tro_flush_wr,
    tro_fwd_s2 && !tro_flush_wr && !tro_end_s3 && tro_fill_s3,
    tro_fwd_commit && tro_commit_drain && !tro_partial,
    tro_fwd_commit && tro_commit_drain && tro_partial,
    tro_fwd_commit && !tro_commit_drain
  };

  // Deferred queue
  wire [DEFER_ADDR_W:0] tro_q_count;

  mw_tro_defer #(
      .DEFER_RECORDS(DEFER_RECORDS)
  ) u_defer (
      .clk            (clk),
      .rst_n          (rst_n),
      .tro_valid_s3   (tro_valid_s3),
      .tro_fire_s3    (tro_fire_s3),
      .tro_type_s3    (tro_type_s3),
      .tro_record_s3  ({tro_type_s3, tro_slot_s3, tro_flow_s3, tro_tag_s3, tro_data_s3}),
      .tro_defer_start(tro_defer_start),
      .tro_q_pop      (tro_q_pop),
      .tro_defer_s3   (tro_defer_s3),
      .tro_defer_room (tro_defer_room),
      .tro_q_valid    (tro_q_valid),
      .tro_q_record   (tro_q_record),
      .tro_q_count    (tro_q_count)
  );

  // Held-flow indices, hold moves and re-injection

  wire tro_give_valid;
  wire [HELD_IDX_W-1:0] tro_give_index;

  // An index freed by a stale FLUSH waits for a cycle without a release of
  // the re-injection engine. The next stale FLUSH is a whole round trip away.
  reg tro_stale_wait;
  reg [HELD_IDX_W-1:0] tro_stale_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tro_stale_wait <= 1'b0;
    end else if (tro_flush_stale) begin
      tro_stale_wait <= 1'b1;
    end else if (!tro_give_valid) begin
      tro_stale_wait <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (tro_flush_stale) begin
      tro_stale_index <= tro_scan_pend_index;
    end
  end
  wire [HELD_IDX_W:0] tro_alloc_next;

  mw_tro_alloc #(
      .FLOWS  (HELD_FLOWS),
      .INDEX_W(HELD_IDX_W)
  ) u_alloc (
      .clk        (clk),
      .rst_n      (rst_n),
      .offer_valid(tro_alloc_valid),
      .offer_index(tro_alloc_index),
      .offer_fresh(tro_alloc_fresh),
      .fresh      (tro_alloc_next),
      .take       (tro_good_end && tro_pend_hold && tro_pend_alloc),
      .take_fresh (tro_pend_fresh),
      .give_valid (tro_give_valid || tro_stale_wait),
      .give_index (tro_give_valid ? tro_give_index : tro_stale_index)
  );

  wire [HELD_SLOT_W-1:0] tro_move_slot = {tro_pend_idx, tro_pend_pos};
  wire [15:0] tro_written;
  wire tro_err_rd_en;
  wire [HELD_SLOT_W-1:0] tro_err_rd_slot;
  wire tro_err_rd_data;

  mw_tro_move u_move (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_valid     (tro_move_push),
      .job_ready     (tro_move_room),
      .job_slot      (tro_move_slot),
      .job_handle    (tro_data_s3[EN_HANDLE_LSB+:HANDLE_W]),
      .job_cells     (tro_data_s3[EN_CELLS_LSB+:CELLS_W]),
      .job_len       (tro_data_s3[EN_FRAME_LEN_LSB+:LEN_W]),
      .job_wait      (tro_pend_split),
      .job_stamp     (tro_moves_pushed + 16'd1),
      .seen          (tro_held_seen),
      .held_base     (held_base),
      .pbf_req_valid (pbf_req_valid),
      .pbf_req_ready (pbf_req_ready),
      .pbf_req_cell  (pbf_req_cell),
      .pbf_rsp_valid (pbf_rsp_valid),
      .pbf_rsp_data  (pbf_rsp_data),
      .pbf_rsp_next  (pbf_rsp_next),
      .mem_wr_valid  (mem_wr_valid),
      .mem_wr_ready  (mem_wr_ready),
      .mem_wr_addr   (mem_wr_addr),
      .mem_wr_len    (mem_wr_len),
      .mem_wr_tag    (mem_wr_tag),
      .mem_wdat_valid(mem_wdat_valid),
      .mem_wdat_ready(mem_wdat_ready),
      .mem_wdat_data (mem_wdat_data),
      .mem_wdat_last (mem_wdat_last),
      .mem_b_valid   (mem_b_valid),
      .mem_b_err     (mem_b_err),
      .free_valid    (free_valid),
      .free_ready    (free_ready),
      .free_head     (free_head),
      .free_cells    (free_cells),
      .moved         (tro_moved),
      .written       (tro_written),
      .err_rd_en     (tro_err_rd_en),
      .err_rd_slot   (tro_err_rd_slot),
      .err_rd_data   (tro_err_rd_data)
  );

  wire tro_frame_sent;
  wire tro_held_err;
  wire tro_sent_valid;
  wire [EPOCH_W-1:0] tro_sent_epoch;

  // A frame whose first pass has been decided is kept: pass 1 of a split
  // resend or tail hold, or a copy held again. Its END pushes a kept job, and
  // every frame of that job is re-injected under the epoch of that START, so
  // every pass of the frame sees one rule version.
  wire tro_move_kept = tro_pend_split || tro_pend_copy;
  wire tro_job_kept = tro_end_s3 && tro_pend_hold && tro_move_kept;

  mw_tro_rij #(
      .DRAINS(DRAINS)
  ) u_rij (
      .clk           (clk),
      .rst_n         (rst_n),
      .len_wr_en     (tro_move_push),
      .len_wr_slot   (tro_move_slot),
      .len_wr_len    (tro_data_s3[EN_FRAME_LEN_LSB+:LEN_W]),
      .len_wr_kept   (tro_move_kept),
      .len_wr_epoch  (tro_pend_epoch),
      .job_valid     (tro_drain_go),
      .job_ready     (tro_rij_room),
      .job_index     (tro_flush_s3 ? tro_held_idx : tro_pend_idx),
      .job_count     (tro_order_cnt),
      .job_order     (tro_order),
      .job_release   (!tro_partial),
      .job_stamp     (tro_moves_pushed + {15'd0, tro_move_push}),
      .job_entry     (tro_drain_at),
      .job_kept      (tro_job_kept),
      .job_epoch     (tro_pend_epoch),
      .moved         (tro_moved),
      .written       (tro_written),
      .held_base     (held_base),
      .mem_rd_valid  (mem_rd_valid),
      .mem_rd_ready  (mem_rd_ready),
      .mem_rd_addr   (mem_rd_addr),
      .mem_rd_len    (mem_rd_len),
      .mem_rd_tag    (mem_rd_tag),
      .mem_rdat_valid(mem_rdat_valid),
      .mem_rdat_data (mem_rdat_data),
      .mem_rdat_last (mem_rdat_last),
      .mem_rdat_err  (mem_rdat_err),
      .mem_rdat_free (mem_rdat_free),
      .rij_valid     (rij_valid),
      .rij_ready     (rij_ready),
      .rij_data      (rij_data),
      .rij_keep      (rij_keep),
      .rij_last      (rij_last),
      .rij_lost      (rij_lost),
      .rij_kept      (rij_kept),
      .rij_epoch     (rij_epoch),
      .err_rd_en     (tro_err_rd_en),
      .err_rd_slot   (tro_err_rd_slot),
      .err_rd_data   (tro_err_rd_data),
      .release_valid (tro_give_valid),
      .release_index (tro_give_index),
      .frame_sent    (tro_frame_sent),
      .sent_valid    (tro_sent_valid),
      .sent_epoch    (tro_sent_epoch),
      .lost_valid    (tro_lost_valid),
      .lost_entry    (tro_lost_entry),
      .lost_kept     (tro_lost_kept),
      .lost_epoch    (tro_lost_epoch),
      .held_err      (tro_held_err)
  );

  // Flight counts of mw_csr: the other frames of a kept job come in again
  // under its epoch, and a kept frame that is lost leaves
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_sent_valid <= 1'b0;
      held_sent_epoch <= {EPOCH_W{1'b0}};
      held_lost_valid <= 1'b0;
      held_lost_epoch <= {EPOCH_W{1'b0}};
    end else begin
      held_sent_valid <= tro_sent_valid;
      held_sent_epoch <= tro_sent_epoch;
      held_lost_valid <= tro_lost_valid && tro_lost_kept;
      held_lost_epoch <= tro_lost_epoch;
    end
  end

  // Held-flow table: an entry is written at a first hold and cleared when the
  // flow's held frames drain or are dropped
  wire tro_table_clear = (tro_good_end && tro_drain_go && !tro_partial) || tro_flush_held ||
      tro_flush_stale;

  mw_tro_scan #(
      .FLOWS  (HELD_FLOWS),
      .INDEX_W(HELD_IDX_W)
  ) u_scan (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_en       (tro_table_clear || (tro_good_end && tro_pend_hold && tro_pend_alloc)),
      .wr_index    (tro_flush_s3 ? tro_scan_pend_index : tro_pend_idx),
      .wr_valid    (!tro_table_clear),
      .wr_flow     (tro_pend_flow),
      .wr_group    (tro_pend_group),
      .tick        (tick),
      .hold_timeout(tro_hold_on ? hold_timeout : 16'd0),
      .fresh       (tro_alloc_next),
      .flush_valid (flush_valid),
      .flush_ready (flush_ready),
      .flush_flow  (flush_flow),
      .flush_kind  (flush_kind),
      .pend_valid  (tro_scan_pend_valid),
      .pend_flow   (tro_scan_pend_flow),
      .pend_group  (tro_scan_pend_group),
      .pend_index  (tro_scan_pend_index),
      .pend_owned  (tro_scan_pend_owned),
      .pend_none   (tro_scan_pend_none),
      .mark_none   (tro_flush_mark),
      .pend_done   (tro_fire_s3 && tro_flush_hit)
  );

  // ---------------------------------------------------------------------------
  // Events: a packet's at its good END, the rest as they happen

  reg [7:0] tro_evt;
  reg [8:0] tro_hold_evt;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tro_evt <= 8'd0;
      tro_hold_evt <= 9'd0;
    end else begin
      tro_evt <= {1'b0, tro_good_end ? tro_pend_events : 7'd0};
      tro_hold_evt <= {
        tro_good_end && tro_pend_hold_events[HEV_HELD_COPY],
        tro_good_end && tro_pend_hold_events[HEV_HELD_DROP],
        tro_flush_timeout,
        tro_held_err,
        tro_drain_new,
        tro_fire_s3 && tro_start_s3 && tro_defer_start && !tro_fromq_s3,
        tro_frame_sent,
        tro_good_end ? tro_pend_hold_events[HEV_OVERFLOW:HEV_HELD] : 2'd0
      };
    end
  end

  assign evt = tro_evt;
  assign hold_evt = tro_hold_evt;

  // Output record; a deferred record does not go out
  reg [REC_DATA_W-1:0] tro_out_data;

  always @* begin
    tro_out_data = tro_data_s3;
    if (tro_start_s3) begin
      tro_out_data[ST_TRO_ACT_LSB+:ST_TRO_ACT_W] = tro_act;
      tro_out_data[ST_TRO_DISC_LSB] = tro_disc;
      tro_out_data[ST_TRO_ANOM_LSB] = tro_anom;
      tro_out_data[ST_TRO_REASON_LSB+:ST_TRO_REASON_W] = tro_reason;
      tro_out_data[ST_SCAN_OFF_LSB+:LEN_W] = tro_scan_off;
      tro_out_data[ST_SCAN_LEN_LSB+:LEN_W] = tro_scan_len;
      tro_out_data[ST_STREAM_OFF_LSB+:SEQ_W] = tro_stream_off;
      tro_out_data[ST_EPOCH_CHG_LSB] = tro_epoch_chg;
      tro_out_data[ST_TRO_SPLIT_LSB] = tro_split;
      tro_out_data[ST_TRO_COPY_LSB] = tro_copy;
    end else if (tro_evict_s3) begin
      tro_out_data[TCP_LSB+:TCP_W] = tro_slice_s3[TCP_W-1:0];
      tro_out_data[HOLD_LSB+:HOLD_W] = tro_slice_s3[TCP_W+:HOLD_W];
      tro_out_data[OWED_LSB+:OWED_W] = tro_slice_s3[SL_OWED+:OWED_W];
      tro_out_data[CX_TRO_EPOCH_VALID_LSB] = 1'b1;
      tro_out_data[CX_TRO_EPOCH_LSB+:EPOCH_W] = tro_slice_s3[SL_EPOCH+:EPOCH_W];
      tro_out_data[CX_TRO_STALE_LSB] = tro_slice_s3[SL_STALE];
    end
  end

  wire [REC_W-1:0] tro_out_record;

  mw_skid #(
      .WIDTH(REC_W)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (tro_valid_s3 && !tro_defer_s3 && !tro_hold_wait && !tro_msg_wait),
      .in_ready (tro_out_ready),
      .in_data  ({tro_type_s3, tro_slot_s3, tro_flow_s3, tro_tag_s3, tro_out_data}),
      .out_valid(dn_valid),
      .out_ready(dn_ready),
      .out_data (tro_out_record)
  );

  assign {dn_type, dn_slot, dn_flow, dn_tag, dn_data} = tro_out_record;

  /* verilator lint_off UNUSEDSIGNAL */
  // Read by the bound checker only
  wire tro_unused_q = &{
    1'b0,
    tro_q_count,
    tro_q_rec_slot,
    tro_drain_end,
    tro_dr_free_found,
    tro_left_at,
    tro_end_dr_hit,
    tro_commit,
    tro_commit_drain,
    tro_partial,
    tro_rank_dist_all
  };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule

