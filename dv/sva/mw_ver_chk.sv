// Bound checker of mw_ver: handshakes, packet framing of events, queue and ring bounds

// One file holds the checkers of the unit and its blocks.
/* verilator lint_off DECLFILENAME */
module mw_ver_chk #(
    parameter int MT_BITS = 46
) (
    input logic               clk,
    input logic               rst_n,
    input logic               up_valid,
    input logic               up_ready,
    input logic               up_ctl_valid,
    input logic [        2:0] up_type,
    input logic               up_lane_valid,
    input logic               dn_valid,
    input logic               dn_ready,
    input logic               dn_ctl_valid,
    input logic [        2:0] dn_type,
    input logic [     1023:0] dn_data,
    input logic               dn_lane_valid,
    input logic [MT_BITS-1:0] dn_lane,
    input logic               init_done,
    input logic [        6:0] queue_count,
    input logic [       12:0] ring_used,
    input logic [        4:0] done_count,
    input logic               marker_done,
    input logic               end_sent,
    input logic [        4:0] pkt_count,
    input logic               rec_push,
    input logic               rec_room_left,
    input logic               evict_taken,
    input logic [       15:0] slot_busy,
    input logic               cw_valid,
    input logic               fill_taken,
    input logic               rs_alloc,
    input logic               rs_prev_marked,
    input logic               rs_read,
    input logic [       15:0] rs_wait,
    input logic               ext_taken,
    input logic               ext_resumed,
    input logic [        2:0] col_count,
    input logic               clear_write,
    input logic [        2:0] clear_count
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  localparam logic [2:0] RecStart = 3'd0;
  localparam logic [2:0] RecEnd = 3'd1;

  // Output handshake
  a_dn_hold :
  assert property (dn_valid && !dn_ready |=> dn_valid);
  a_dn_stable :
  assert property (dn_valid && !dn_ready |=> $stable(
      {dn_ctl_valid, dn_type, dn_data, dn_lane_valid, dn_lane}
  ));
  a_dn_something :
  assert property (dn_valid |-> dn_ctl_valid || dn_lane_valid);

  // Nothing accepted before the unit runs
  a_ready_after_init :
  assert property (!init_done |-> !up_ready);

  // A lane beat shares a beat with START or END only
  a_up_lane_no_token :
  assume property (up_valid && up_ctl_valid && up_lane_valid |-> up_type == RecStart || up_type == RecEnd);
  a_dn_lane_no_token :
  assert property (dn_valid && dn_ctl_valid && dn_lane_valid |-> dn_type == RecStart);

  // Events only inside a packet
  logic in_packet;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_packet <= 1'b0;
    end else if (dn_valid && dn_ready && dn_ctl_valid) begin
      if (dn_type == RecStart) in_packet <= 1'b1;
      else if (dn_type == RecEnd) in_packet <= 1'b0;
    end
  end

  a_event_in_packet :
  assert property (dn_valid && dn_lane_valid && !(dn_ctl_valid && dn_type == RecStart) |-> in_packet);
  a_start_outside :
  assert property (dn_valid && dn_ctl_valid && dn_type == RecStart |-> !in_packet);
  a_end_inside :
  assert property (dn_valid && dn_ctl_valid && dn_type == RecEnd |-> in_packet);

  // Queue and ring bounds
  a_queue_bound :
  assert property (queue_count <= 7'd64);
  a_ring_bound :
  assert property (ring_used <= 13'd4096);

  // An END leaves only after its packet's last candidate, at the earliest in
  // the cycle its marker retires
  a_end_after_marker :
  assert property (end_sent |-> done_count != 5'd0 || marker_done);
  a_done_bound :
  assert property (done_count <= pkt_count);

  // Chains: an EVICT reads the slot only after its packets wrote back, one
  // write a cycle into the chain RAM, a resume read no earlier than the
  // write-back it waits for, a packet's resumed chains after the previous
  // packet's marker and ahead of its own entries
  a_evict_after_writeback :
  assert property (evict_taken |-> slot_busy == 16'd0);
  a_chain_write_port :
  assert property (!(cw_valid && fill_taken));
  a_resume_after_marker :
  assert property (rs_alloc |-> rs_prev_marked);
  a_resume_read_after_writeback :
  assert property (rs_read |-> rs_wait == 16'd0);
  a_entries_after_resume :
  assert property (ext_taken |-> ext_resumed);
  a_chain_bound :
  assert property (col_count <= 3'd4);
  // A packet that younger ones of its slot need not wait for writes back no chain
  a_clear_writes_zero :
  assert property (clear_write |-> clear_count == 3'd0);

  // The record stage always finds room in the record FIFO
  a_record_room :
  assert property (rec_push |-> rec_room_left);

endmodule

bind mw_ver mw_ver_chk #(
    .MT_BITS(MT_W)
) u_mw_ver_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .up_valid      (up_valid),
    .up_ready      (up_ready),
    .up_ctl_valid  (up_ctl_valid),
    .up_type       (up_type),
    .up_lane_valid (up_lane_valid),
    .dn_valid      (dn_valid),
    .dn_ready      (dn_ready),
    .dn_ctl_valid  (dn_ctl_valid),
    .dn_type       (dn_type),
    .dn_data       (dn_data),
    .dn_lane_valid (dn_lane_valid),
    .dn_lane       (dn_lane),
    .init_done     (init_done),
    .queue_count   (u_queue.count),
    .ring_used     (ring_used),
    .done_count    (done_count),
    .marker_done   (marker_done),
    .end_sent      (end_sent),
    .pkt_count     (pkt_count),
    .rec_push      (rec_valid),
    .rec_room_left (unused_rec_ready),
    .evict_taken   (is_evict),
    .slot_busy     (slot_busy),
    .cw_valid      (cw_valid),
    .fill_taken    (is_fill),
    .rs_alloc      (rs_alloc),
    .rs_prev_marked(pkt_marked[rs_seq]),
    .rs_read       (resume_read),
    .rs_wait       (pkt_wait[16*resume_seq+:16] & wait_mask),
    .ext_taken     (ext_valid && ext_ready),
    .ext_resumed   (pkt_resumed[ext_seq]),
    .col_count     (col_count),
    .clear_write   (cw_valid && cw_write && pkt_clear[cw_seq]),
    .clear_count   (cw_entry[2:0])
);

// Candidate queue: results land on busy entries, retirement in order
module mw_ver_queue_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [ 6:0] count,
    input logic        root_issue,
    input logic [ 2:0] root_state,
    input logic        rres_valid,
    input logic [ 2:0] rres_state,
    input logic [ 1:0] lres_valid,
    input logic [ 2:0] lres_state0,
    input logic [ 2:0] lres_state1,
    input logic        head_free,
    input logic        head_is_marker,
    input logic [ 2:0] head_state,
    input logic        event_take,
    input logic        head_event,
    input logic [12:0] head_ring,
    input logic [12:0] head_entry_ring,
    input logic [ 6:0] root_ahead
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  localparam logic [2:0] StNew = 3'd1;
  localparam logic [2:0] StBusy = 3'd3;
  localparam logic [2:0] StDone = 3'd4;

  a_count :
  assert property (count <= 7'd64);
  a_root_new :
  assert property (root_issue |-> root_state == StNew);
  a_root_result_busy :
  assert property (rres_valid |-> rres_state == StBusy);
  a_lane0_result_busy :
  assert property (lres_valid[0] |-> lres_state0 == StBusy);
  a_lane1_result_busy :
  assert property (lres_valid[1] |-> lres_state1 == StBusy);
  a_free_done :
  assert property (head_free |-> head_is_marker || head_state == StDone);
  a_take_event :
  assert property (event_take |-> head_event);
  a_head_ring :
  assert property (count != 7'd0 |-> head_ring == head_entry_ring);
  a_root_in_queue :
  assert property (root_ahead <= count);

endmodule

// Extraction: candidates of one packet leave in start-offset order
module mw_ver_extract_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        alloc_valid,
    input logic        alloc_ready,
    input logic        alloc_marker,
    input logic [31:0] alloc_off
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic        have_last;
  logic [31:0] last_off;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      have_last <= 1'b0;
    end else if (alloc_valid && alloc_ready) begin
      have_last <= !alloc_marker;
      last_off  <= alloc_off;
    end
  end

  a_start_order :
  assert property (alloc_valid && alloc_ready && !alloc_marker && have_last |-> $signed(
      alloc_off - last_off
  ) >= 0);

endmodule

// Compare lane: a qualifier's late ring read never meets a node step
module mw_ver_lane_chk (
    input logic clk,
    input logic rst_n,
    input logic qual_read_slot,
    input logic c0_valid,
    input logic c0_qmode,
    input logic issue_valid,
    input logic stream_active
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_ring_port :
  assert property (qual_read_slot |-> !(c0_valid && !c0_qmode));
  a_qual_not_streaming :
  assert property (issue_valid && c0_qmode |-> !stream_active || $rose(stream_active));

endmodule

bind mw_ver_queue mw_ver_queue_chk u_mw_ver_queue_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .count          (count),
    .root_issue     (root_issue),
    .root_state     (q_state[root_i]),
    .rres_valid     (rres_valid),
    .rres_state     (q_state[rres_idx]),
    .lres_valid     (lres_valid),
    .lres_state0    (q_state[result_idx[0]]),
    .lres_state1    (q_state[result_idx[1]]),
    .head_free      (head_free),
    .head_is_marker (head_is_marker),
    .head_state     (q_state[head_i]),
    .event_take     (event_take),
    .head_event     (head_event),
    .head_ring      (head_ring),
    .head_entry_ring(q_ring[head_i]),
    .root_ahead     (root_ptr - head_ptr)
);

bind mw_ver_extract mw_ver_extract_chk u_mw_ver_extract_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .alloc_valid (alloc_valid),
    .alloc_ready (alloc_ready),
    .alloc_marker(alloc_marker),
    .alloc_off   (alloc_off)
);

bind mw_ver_lane mw_ver_lane_chk u_mw_ver_lane_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .qual_read_slot(qual_read_slot),
    .c0_valid      (c0_valid),
    .c0_qmode      (c0_qmode),
    .issue_valid   (issue_valid),
    .stream_active (stream_active)
);
