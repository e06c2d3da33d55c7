// Checker of verdict and egress: handshakes, one reason per packet, cell credits

module mw_vdt_chk #(
    parameter int CELL_BUFFER = 3
) (
    input logic clk,
    input logic rst_n,

    input logic          up_valid,
    input logic          up_ready,
    input logic          pbf_req_valid,
    input logic          pbf_req_ready,
    input logic [  11:0] pbf_req_cell,
    input logic          pbf_rsp_valid,
    input logic          free_valid,
    input logic          free_ready,
    input logic [  11:0] free_head,
    input logic [   5:0] free_cells,
    input logic [ 511:0] m_axis_tdata,
    input logic [  63:0] m_axis_tkeep,
    input logic          m_axis_tlast,
    input logic          m_axis_tuser,
    input logic          m_axis_tvalid,
    input logic          m_axis_tready,
    input logic          ev_valid,
    input logic          ev_ready,
    input logic [  12:0] ev_slot,
    input logic [  23:0] ev_flow,
    input logic [1023:0] ev_ctx,
    input logic          ev_static_dirty,
    input logic          al_valid,
    input logic          al_ready,
    input logic [ 511:0] al_data,
    input logic          mir_valid,
    input logic          mir_ready,
    input logic [  11:0] mir_handle,
    input logic [  13:0] mir_len,
    input logic          mir_rel_fire,
    input logic          mir_rel_finished,
    input logic          done_valid,
    input logic          held_done_valid,
    input logic          held_left_valid,
    input logic          init_done,
    input logic [   9:0] evt,

    // Internal: decision and egress credits
    input logic       vdt_decide,
    input logic       vdt_held_done,
    input logic       vdt_lost,
    input logic [2:0] egr_inflight,
    input logic [2:0] egr_buffered,
    input logic       egr_meta_valid
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic [6:0] reasons;
  logic tkeep_contiguous;

  assign reasons = {evt[8], evt[5:0]};
  assign tkeep_contiguous = (m_axis_tkeep & (m_axis_tkeep + 64'd1)) == 64'd0;

  // Closed until ready to run
  a_closed_in_init :
  assert property (!init_done |-> !up_ready);

  // Handshakes hold their payload
  a_axis_hold :
  assert property (m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tkeep
  ) && $stable(
      m_axis_tlast
  ));
  a_req_hold :
  assert property (pbf_req_valid && !pbf_req_ready |=> pbf_req_valid && $stable(pbf_req_cell));
  a_free_hold :
  assert property (free_valid && !free_ready |=> free_valid && $stable(
      free_head
  ) && $stable(
      free_cells
  ));
  a_ev_hold :
  assert property (ev_valid && !ev_ready |=> ev_valid && $stable(
      ev_slot
  ) && $stable(
      ev_flow
  ) && $stable(
      ev_ctx
  ) && $stable(
      ev_static_dirty
  ));
  a_al_hold :
  assert property (al_valid && !al_ready |=> al_valid && $stable(al_data));

  // Beats: full except the last, which keeps bytes from byte 0
  a_tkeep_full :
  assert property (m_axis_tvalid && !m_axis_tlast |-> m_axis_tkeep == '1);
  a_tkeep_last :
  assert property (m_axis_tvalid && m_axis_tlast |-> m_axis_tkeep[0] && tkeep_contiguous);
  a_tuser_zero :
  assert property (!m_axis_tuser);

  // Every decided packet counts exactly one reason, and only then. A held packet's
  // good END counts none, because its re-injected copy is decided later, and a lost
  // held frame counts none, because mw_tro counts it.
  a_one_reason :
  assert property ($past(vdt_decide && !vdt_held_done && !vdt_lost) |-> $onehot(reasons));
  a_held_no_reason :
  assert property ($past(vdt_held_done || (vdt_decide && vdt_lost)) |-> reasons == '0);
  a_reason_at_decision :
  assert property (!$past(vdt_decide) |-> reasons == '0 && !evt[6] && !evt[7] && !evt[9]);
  a_mirror_busy :
  assert property (evt[9] |-> evt[7]);

  // A held END leaves the epoch count only when its frame is not kept
  a_held_left :
  assert property (held_left_valid |-> held_done_valid);
  c_held_kept :
  cover property (held_done_valid && !held_left_valid);

  // Cell reads never outrun the buffer, and a response has a request behind it
  a_credit :
  assert property (4'(egr_inflight) + 4'(egr_buffered) <= 4'(CELL_BUFFER));
  a_rsp_expected :
  assert property (pbf_rsp_valid |-> egr_meta_valid);

  // One done pulse per release
  a_done_after_free :
  assert property (done_valid |-> $past(free_valid && free_ready));
  a_free_done :
  assert property (free_valid && free_ready |=> done_valid);
  a_free_cells :
  assert property (free_valid |-> free_cells != '0);

  // Mirror requests held until taken
  a_mir_hold :
  assert property (mir_valid && !mir_ready |=> mir_valid && $stable({mir_handle, mir_len}));

  // A mirrored frame is freed only after mw_hif has read it
  a_mir_release :
  assert property (mir_rel_fire |-> mir_rel_finished);

  // Upstream handshake is the driver's, but a record must not vanish
  a_up_hold :
  assert property (up_valid && !up_ready |=> up_valid);

  c_axis_stall :
  cover property (m_axis_tvalid && !m_axis_tready);

endmodule

bind mw_vdt mw_vdt_chk u_mw_vdt_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .up_valid        (up_valid),
    .up_ready        (up_ready),
    .pbf_req_valid   (pbf_req_valid),
    .pbf_req_ready   (pbf_req_ready),
    .pbf_req_cell    (pbf_req_cell),
    .pbf_rsp_valid   (pbf_rsp_valid),
    .free_valid      (free_valid),
    .free_ready      (free_ready),
    .free_head       (free_head),
    .free_cells      (free_cells),
    .m_axis_tdata    (m_axis_tdata),
    .m_axis_tkeep    (m_axis_tkeep),
    .m_axis_tlast    (m_axis_tlast),
    .m_axis_tuser    (m_axis_tuser),
    .m_axis_tvalid   (m_axis_tvalid),
    .m_axis_tready   (m_axis_tready),
    .ev_valid        (ev_valid),
    .ev_ready        (ev_ready),
    .ev_slot         (ev_slot),
    .ev_flow         (ev_flow),
    .ev_ctx          (ev_ctx),
    .ev_static_dirty (ev_static_dirty),
    .al_valid        (al_valid),
    .al_ready        (al_ready),
    .al_data         (al_data),
    .mir_valid       (mir_valid),
    .mir_ready       (mir_ready),
    .mir_handle      (mir_handle),
    .mir_len         (mir_len),
    .mir_rel_fire    (u_mirror.mir_rel_fire),
    .mir_rel_finished(u_mirror.mir_finished[u_mirror.mir_rel_ptr]),
    .done_valid      (done_valid),
    .held_done_valid (held_done_valid),
    .held_left_valid (held_left_valid),
    .init_done       (init_done),
    .evt             (evt),
    .vdt_decide      (vdt_decide),
    .vdt_held_done   (vdt_held_done),
    .vdt_lost        (vdt_lost),
    .egr_inflight    ({1'b0, u_egress.egr_inflight}),
    .egr_buffered    ({1'b0, u_egress.egr_buffered}),
    .egr_meta_valid  (u_egress.egr_meta_valid)
);
