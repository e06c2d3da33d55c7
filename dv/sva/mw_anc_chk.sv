// Bound checker of the anchor scanner

module mw_anc_chk #(
    parameter int SLOT_W = 13,
    parameter int FLOW_W = 24,
    parameter int TAG_W  = 8
) (
    input logic clk,
    input logic rst_n,
    input logic up_valid,
    input logic up_ready,
    input logic dn_valid,
    input logic dn_ready,
    input logic dn_ctl_valid,
    input logic [2:0] dn_type,
    input logic [SLOT_W-1:0] dn_slot,
    input logic [FLOW_W-1:0] dn_flow,
    input logic [TAG_W-1:0] dn_tag,
    input logic [1023:0] dn_data,
    input logic dn_lane_valid,
    input logic [391:0] dn_lane,
    input logic pbf_req_valid,
    input logic pbf_rsp_valid,
    input logic meta_valid,
    input logic cell_push,
    input logic cell_room,
    input logic out_push,
    input logic out_room,
    input logic [1:0] seq_mode,
    input logic seq_rec_load,
    input logic [2:0] seq_rec_type,
    input logic init_done,
    input logic [1:0] evt
);

  `include "mw_stream.vh"

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic [5:0] lane_count;
  logic [PL_HITS_W-1:0] lane_hits;
  logic lane_tail;
  logic lane_last;
  logic [31:0] count_mask;
  logic dn_fire;
  logic in_packet;

  assign lane_count = dn_lane[PL_COUNT_LSB+:PL_COUNT_W];
  assign lane_hits = dn_lane[PL_HITS_LSB+:PL_HITS_W];
  assign lane_tail = dn_lane[PL_TAIL_LSB];
  assign lane_last = dn_lane[PL_LAST_LSB];
  assign count_mask = (lane_count >= 6'd32) ? 32'hffff_ffff : ((32'd1 << lane_count) - 32'd1);
  assign dn_fire = dn_valid && dn_ready;

  // Nothing moves in reset or before the unit is up
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !up_ready && !dn_valid && !pbf_req_valid);
  a_ready_after_init :
  assert property (up_ready |-> init_done);

  // Output handshake: a beat waits unchanged
  a_dn_hold :
  assert property (dn_valid && !dn_ready |=> dn_valid && $stable(
      {dn_ctl_valid, dn_type, dn_slot, dn_flow, dn_tag, dn_data, dn_lane_valid, dn_lane}
  ));
  a_dn_parts :
  assert property (dn_valid == (dn_ctl_valid || dn_lane_valid));

  // Beat pairing: a START brings the tail beat, an END the last beat, a token none
  a_token_alone :
  assert property (dn_ctl_valid && dn_lane_valid |-> dn_type == REC_START || dn_type == REC_END);
  a_start_tail :
  assert property (dn_ctl_valid && dn_lane_valid && dn_type == REC_START |-> lane_tail && !lane_last);
  a_end_last :
  assert property (dn_ctl_valid && dn_lane_valid && dn_type == REC_END |-> lane_last && !lane_tail);
  a_tail_with_start :
  assert property (dn_lane_valid && lane_tail |-> dn_ctl_valid && dn_type == REC_START);

  // Lane contents
  a_tail_count :
  assert property (dn_lane_valid && lane_tail |-> lane_count <= 6'd15 && lane_hits == '0);
  a_beat_count :
  assert property (dn_lane_valid |-> lane_count <= 6'd32);
  a_full_unless_last :
  assert property (dn_lane_valid && !lane_tail && !lane_last |-> lane_count == 6'd32);
  a_hits_in_count :
  assert property (dn_lane_valid |-> (lane_hits[31:0] & ~count_mask) == '0 &&
      (lane_hits[63:32] & ~count_mask) == '0 && (lane_hits[95:64] & ~count_mask) == '0);

  // Packet framing on the output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_packet <= 1'b0;
    end else if (dn_fire) begin
      if (dn_ctl_valid && dn_type == REC_START && dn_lane_valid) begin
        in_packet <= 1'b1;
      end else if (dn_ctl_valid && dn_type == REC_END) begin
        in_packet <= 1'b0;
      end
    end
  end

  a_packet_end_only :
  assert property (in_packet && dn_ctl_valid |-> dn_type == REC_END);
  a_lane_in_packet :
  assert property (!in_packet && dn_lane_valid |-> dn_ctl_valid && dn_type == REC_START);

  // Cell reads: a response only for a read in flight
  a_rsp_expected :
  assert property (pbf_rsp_valid |-> meta_valid);

  // Queues that have no backpressure never overflow
  a_cell_room :
  assert property (cell_push |-> cell_room);
  a_out_room :
  assert property (out_push |-> out_room);

  // Inside a scanned packet the sequencer takes only its END
  a_seq_end :
  assert property (seq_rec_load && seq_mode != 2'd0 |-> seq_rec_type == REC_END);

  // Events
  a_evt_stall :
  assert property (evt[1] |-> $past(dn_valid && !dn_ready));
  a_evt_hit :
  assert property (evt[0] |-> $past(dn_fire && dn_lane_valid && lane_hits != '0));

  // Upstream handshake is the driver's, but a record must not vanish
  a_up_hold :
  assert property (up_valid && !up_ready |=> up_valid);

endmodule

bind mw_anc mw_anc_chk #(
    .SLOT_W(REC_SLOT_W),
    .FLOW_W(REC_FLOW_W),
    .TAG_W (REC_TAG_W)
) u_mw_anc_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .up_valid     (up_valid),
    .up_ready     (up_ready),
    .dn_valid     (dn_valid),
    .dn_ready     (dn_ready),
    .dn_ctl_valid (dn_ctl_valid),
    .dn_type      (dn_type),
    .dn_slot      (dn_slot),
    .dn_flow      (dn_flow),
    .dn_tag       (dn_tag),
    .dn_data      (dn_data),
    .dn_lane_valid(dn_lane_valid),
    .dn_lane      (dn_lane),
    .pbf_req_valid(pbf_req_valid),
    .pbf_rsp_valid(pbf_rsp_valid),
    .meta_valid   (u_fetch.meta_rd_valid),
    .cell_push    (u_fetch.cell_push),
    .cell_room    (u_fetch.cell_wr_ready),
    .out_push     (u_bloom.b_valid && u_bloom.b_last),
    .out_room     (u_bloom.out_wr_ready_unused),
    .seq_mode     (u_seq.seq_mode),
    .seq_rec_load (u_seq.rec_ready),
    .seq_rec_type (u_seq.head_type),
    .init_done    (init_done),
    .evt          (evt)
);
