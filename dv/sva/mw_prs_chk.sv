// Bound checker of mw_prs: handshakes, reservation order, record order, credits and stamps
module mw_prs_chk #(
    parameter int PARK_ENTRIES = 256,
    parameter int START_DEPTH  = 8
) (
    input logic          clk,
    input logic          rst_n,
    input logic          init_done,
    input logic          s_axis_tready,
    input logic          rij_valid,
    input logic          rij_ready,
    input logic          rij_last,
    input logic          rij_kept,
    input logic [   7:0] rij_epoch,
    input logic          rsv_valid,
    input logic          rsv_ready,
    input logic [   5:0] rsv_cells,
    input logic          rsv_reinj,
    input logic          wr_valid,
    input logic          wr_ready,
    input logic [ 511:0] wr_data,
    input logic          wr_last,
    input logic [   6:0] wr_bytes,
    input logic          park_credit,
    input logic          dn_valid,
    input logic          dn_ready,
    input logic [   2:0] dn_type,
    input logic [1023:0] dn_data,
    input logic [   7:0] evt,
    input logic          mux_busy,
    input logic          mux_reinj,
    input logic          fifo_rd_ready,
    input logic          rij_beat_ready,
    input logic          park_credit_q,
    input logic          mac_admit,
    input logic [   9:0] park_credits,
    input logic          park_credits_loaded,
    input logic [   4:0] start_used,
    input logic          parse_valid,
    input logic          start_wr_ready,
    input logic          end_push,
    input logic          end_wr_ready,
    input logic          stamp,
    input logic          s2_valid,
    input logic          s2_go,
    input logic          s2_first,
    input logic          s2_reinj,
    input logic          s2_kept
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  localparam logic [2:0] RecStart = 3'd0;
  localparam logic [2:0] RecEnd = 3'd1;
  localparam int BeatsMax = 144;

  logic rsv_fire;
  logic wr_fire;
  logic dn_fire;

  assign rsv_fire = rsv_valid && rsv_ready;
  assign wr_fire  = wr_valid && wr_ready;
  assign dn_fire  = dn_valid && dn_ready;

  // Handshake payloads held while stalled
  a_rsv_stable :
  assert property (rsv_valid && !rsv_ready |=> rsv_valid && $stable(
      rsv_cells
  ) && $stable(
      rsv_reinj
  ));
  a_wr_stable :
  assert property (wr_valid && !wr_ready |=> wr_valid && $stable(
      wr_data
  ) && $stable(
      wr_last
  ) && $stable(
      wr_bytes
  ));
  a_dn_stable :
  assert property (dn_valid && !dn_ready |=> dn_valid && $stable(dn_type) && $stable(dn_data));

  // Nothing accepted before init or in the first cycle after reset
  a_tready_init :
  assert property (s_axis_tready |-> init_done);
  a_rij_init :
  assert property (rij_ready |-> init_done);
  a_no_first_cycle :
  assert property (!$past(rst_n) |-> !s_axis_tready && !rij_ready);

  // Reservation size and beat sizes
  a_rsv_cells :
  assert property (rsv_valid |-> rsv_cells >= 6'd1 && rsv_cells <= 6'd36);
  a_wr_bytes :
  assert property (wr_valid |-> wr_bytes >= 7'd1 && wr_bytes <= 7'd64);
  a_wr_full_beat :
  assert property (wr_valid && !wr_last |-> wr_bytes == 7'd64);

  // One reservation before the first beat of every buffer frame, at most 144 beats
  logic reserved;
  logic in_frame;
  int unsigned frame_beats;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved <= 1'b0;
      in_frame <= 1'b0;
      frame_beats <= 0;
    end else begin
      if (rsv_fire) begin
        reserved <= 1'b1;
      end else if (wr_fire && !in_frame) begin
        reserved <= 1'b0;
      end
      if (wr_fire) begin
        in_frame <= !wr_last;
        frame_beats <= wr_last ? 0 : frame_beats + 1;
      end
    end
  end

  a_rsv_before_beat :
  assert property (wr_fire && !in_frame |-> reserved);
  a_one_reservation :
  assert property (rsv_fire |-> !reserved);
  a_frame_beats :
  assert property (wr_fire |-> frame_beats < BeatsMax);

  // START and END alternate on the output
  logic after_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      after_start <= 1'b0;
    end else if (dn_fire) begin
      after_start <= !after_start;
    end
  end

  a_record_order :
  assert property (dn_valid |-> dn_type == (after_start ? RecEnd : RecStart));

  // Mux holds one source for a whole frame
  a_mux_hold_mac :
  assert property (mux_busy && !mux_reinj |-> !rij_beat_ready);
  a_mux_hold_reinj :
  assert property (mux_busy && mux_reinj |-> !fifo_rd_ready);

  // A MAC frame is admitted only with a park credit
  a_park_sample :
  assert property ($past(rst_n) |-> park_credit_q == $past(park_credit));
  a_park_credit :
  assert property (mac_admit |-> park_credits_loaded && park_credits != 10'd0);
  a_park_ceiling :
  assert property (park_credits <= 10'(PARK_ENTRIES));
  a_park_return :
  assert property (park_credit_q && !mac_admit |-> park_credits_loaded &&
                   park_credits < 10'(PARK_ENTRIES));
  a_park_before_init :
  assert property (!park_credits_loaded |-> park_credits == 10'd0);

  // A re-injected frame keeps one kept flag and epoch over all its beats
  logic rij_in_frame;
  logic rij_frame_kept;
  logic [7:0] rij_frame_epoch;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rij_in_frame <= 1'b0;
      rij_frame_kept <= 1'b0;
      rij_frame_epoch <= 8'd0;
    end else if (rij_valid && rij_ready) begin
      rij_in_frame <= !rij_last;
      if (!rij_in_frame) begin
        rij_frame_kept  <= rij_kept;
        rij_frame_epoch <= rij_epoch;
      end
    end
  end

  a_rij_kept_stable :
  assert property (rij_valid && rij_in_frame |-> rij_kept == rij_frame_kept &&
                   (!rij_kept || rij_epoch == rij_frame_epoch));

  // Every MAC frame is stamped, a kept re-injected frame never
  a_kept_reinj :
  assert property (s2_valid && s2_kept |-> s2_reinj);
  a_stamp_mac :
  assert property ($past(s2_go && s2_first && !s2_reinj) |-> stamp);
  a_kept_no_stamp :
  assert property ($past(s2_go && s2_first && s2_kept) |-> !stamp);
  a_stamp_first :
  assert property (stamp |-> $past(s2_go && s2_first));

  // Record queues never overflow
  a_start_credit :
  assert property (start_used <= 5'(START_DEPTH));
  a_start_room :
  assert property (parse_valid |-> start_wr_ready);
  a_end_room :
  assert property (end_push |-> end_wr_ready);

  // Frame status events come with the frame event, parse events one at a time
  a_status_event :
  assert property ((evt[1] || evt[2] || evt[3] || evt[4]) |-> evt[0]);
  a_status_onehot :
  assert property ($onehot0(evt[4:1]));
  a_parse_onehot :
  assert property ($onehot0(evt[7:5]));

endmodule

bind mw_prs mw_prs_chk #(
    .PARK_ENTRIES(PARK_ENTRIES),
    .START_DEPTH (START_DEPTH)
) u_prs_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .init_done          (init_done),
    .s_axis_tready      (s_axis_tready),
    .rij_valid          (rij_valid),
    .rij_ready          (rij_ready),
    .rij_last           (rij_last),
    .rij_kept           (rij_kept),
    .rij_epoch          (rij_epoch),
    .rsv_valid          (rsv_valid),
    .rsv_ready          (rsv_ready),
    .rsv_cells          (rsv_cells),
    .rsv_reinj          (rsv_reinj),
    .wr_valid           (wr_valid),
    .wr_ready           (wr_ready),
    .wr_data            (wr_data),
    .wr_last            (wr_last),
    .wr_bytes           (wr_bytes),
    .park_credit        (park_credit),
    .dn_valid           (dn_valid),
    .dn_ready           (dn_ready),
    .dn_type            (dn_type),
    .dn_data            (dn_data),
    .evt                (evt),
    .mux_busy           (mux_busy),
    .mux_reinj          (mux_reinj),
    .fifo_rd_ready      (fifo_rd_ready),
    .rij_beat_ready     (rij_beat_ready),
    .park_credit_q      (park_credit_q),
    .mac_admit          (mac_admit),
    .park_credits       (park_credits),
    .park_credits_loaded(park_credits_loaded),
    .start_used         (start_used),
    .parse_valid        (parse_valid),
    .start_wr_ready     (start_wr_ready),
    .end_push           (end_push),
    .end_wr_ready       (end_wr_ready),
    .stamp              (stamp),
    .s2_valid           (s2_valid),
    .s2_go              (s2_go),
    .s2_first           (s2_first),
    .s2_reinj           (s2_reinj),
    .s2_kept            (s2_kept)
);
