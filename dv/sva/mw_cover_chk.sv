// Cover points of the test plan, counted at the unit boundaries of mw_top and on the ports of
// mw_prs, mw_flw, mw_tro and mw_hif

// The unit checkers share this file
/* verilator lint_off DECLFILENAME */
// The checkers' disable iff samples rst_n on the clock, while the design resets asynchronously.
/* verilator lint_off SYNCASYNCNET */

// Only a few fields of each record are counted
/* verilator lint_off UNUSEDSIGNAL */
module mw_cover_chk (
    input logic clk,
    input logic rst_n,

    input logic [127:0] evt,

    input logic          flw_valid,
    input logic          flw_ready,
    input logic [   2:0] flw_type,
    input logic [1023:0] flw_data,

    input logic          tro_valid,
    input logic          tro_ready,
    input logic [   2:0] tro_type,
    input logic [1023:0] tro_data,

    input logic         anc_valid,
    input logic         anc_ready,
    input logic         anc_lane_valid,
    input logic [391:0] anc_lane,

    input logic          rul_valid,
    input logic          rul_ready,
    input logic [   2:0] rul_type,
    input logic [1023:0] rul_data,

    input logic ev_valid,
    input logic ev_ready,
    input logic ev_static_dirty,

    input logic m_axis_tvalid,
    input logic m_axis_tready
);
  /* verilator lint_on UNUSEDSIGNAL */

  `include "mw_stream.vh"
  `include "mw_csr_map.vh"

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  localparam logic [7:0] ProtoTcp = 8'd6;
  localparam int FlagFin = 0;
  localparam int FlagSyn = 1;
  localparam int FlagRst = 2;

  // Records on each boundary
  logic flw_start, tro_start, rul_end;
  logic flw_tcp, tro_tcp;
  logic [ST_TRO_ACT_W-1:0] tro_act;
  logic [1:0] rul_verdict;

  assign flw_start = flw_valid && flw_ready && flw_type == REC_START;
  assign flw_tcp = flw_data[ST_IP_VALID_LSB] && flw_data[ST_PROTO_LSB+:8] == ProtoTcp;

  assign tro_start = tro_valid && tro_ready && tro_type == REC_START;
  assign tro_act = tro_data[ST_TRO_ACT_LSB+:ST_TRO_ACT_W];
  assign tro_tcp = tro_data[ST_IP_VALID_LSB] && tro_data[ST_PROTO_LSB+:8] == ProtoTcp;

  assign rul_end = rul_valid && rul_ready && rul_type == REC_END && rul_data[EN_RUL_VALID_LSB];
  assign rul_verdict = rul_data[EN_RUL_ACT_LSB+:2];

  // flow
  c_evict_static :
  cover property (ev_valid && ev_ready && ev_static_dirty);
  c_evict_no_static :
  cover property (ev_valid && ev_ready && !ev_static_dirty);
  c_flow_park :
  cover property (evt[EVT_FLW_PARK]);

  // ordering
  c_tro_inorder :
  cover property (evt[EVT_TRO_INORDER]);
  c_tro_trimmed :
  cover property (evt[EVT_TRO_RETRANS]);
  c_tro_overlap :
  cover property (tro_start && tro_tcp && tro_act == TRO_SCAN && tro_data[ST_SCAN_OFF_LSB+:14] != 14'd0);
  c_tro_gap_open :
  cover property (evt[EVT_TRO_FAIL_OPEN]);
  c_tro_gap_closed :
  cover property (evt[EVT_TRO_FAIL_CLOSED]);
  c_tcp_syn :
  cover property (flw_start && flw_tcp && flw_data[ST_TCP_FLAGS_LSB+FlagSyn]);
  c_tcp_fin :
  cover property (flw_start && flw_tcp && flw_data[ST_TCP_FLAGS_LSB+FlagFin]);
  c_tcp_rst :
  cover property (flw_start && flw_tcp && flw_data[ST_TCP_FLAGS_LSB+FlagRst]);
  c_tro_hold :
  cover property (evt[EVT_TRO_HELD]);
  c_tro_drain :
  cover property (evt[EVT_TRO_DRAIN]);
  c_tro_defer :
  cover property (evt[EVT_TRO_DEFER]);

  // scan: hit bit 32 * class + byte of a data beat
  logic lane_fire;
  logic [31:0] class_hits[3];
  logic tail_bytes_q;
  logic [2:0] tail_reach;

  assign lane_fire = anc_valid && anc_ready && anc_lane_valid;
  assign class_hits[0] = anc_lane[PL_HITS_LSB+:32];
  assign class_hits[1] = anc_lane[PL_HITS_LSB+32+:32];
  assign class_hits[2] = anc_lane[PL_HITS_LSB+64+:32];

  // A window of 4, 8 or 16 bytes that ends in the first bytes of the first data beat
  // reaches back into the tail.
  assign tail_reach[0] = |class_hits[0][2:0];
  assign tail_reach[1] = |class_hits[1][6:0];
  assign tail_reach[2] = |class_hits[2][14:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) tail_bytes_q <= 1'b0;
    else if (lane_fire)
      tail_bytes_q <= anc_lane[PL_TAIL_LSB] && anc_lane[PL_COUNT_LSB+:PL_COUNT_W] != '0;
  end

  c_anchor_class_4 :
  cover property (lane_fire && class_hits[0] != '0);
  c_anchor_class_8 :
  cover property (lane_fire && class_hits[1] != '0);
  c_anchor_class_16 :
  cover property (lane_fire && class_hits[2] != '0);
  c_tail_candidate :
  cover property (lane_fire && tail_bytes_q && !anc_lane[PL_TAIL_LSB] && tail_reach != '0);
  c_anc_stall :
  cover property (evt[EVT_ANC_STALL]);

  // rules
  c_set_overflow :
  cover property (evt[EVT_RUL_SET_OVF]);
  c_verdict_pass :
  cover property (rul_end && rul_verdict == VERDICT_PASS);
  c_verdict_drop :
  cover property (rul_end && rul_verdict == VERDICT_DROP);
  c_verdict_block :
  cover property (rul_end && rul_verdict == VERDICT_BLOCK);
  c_alert :
  cover property (rul_valid && rul_ready && rul_type == REC_END && rul_data[EN_RUL_ALERT_VALID_LSB]);

  // egress
  c_drop_rule :
  cover property (evt[EVT_VDT_DROP_RULE]);
  c_drop_blocked :
  cover property (evt[EVT_VDT_DROP_BLOCKED]);
  c_drop_frame :
  cover property (evt[EVT_VDT_DROP_FRAME]);
  c_drop_parse :
  cover property (evt[EVT_VDT_DROP_PARSE]);
  c_drop_fail :
  cover property (evt[EVT_VDT_DROP_FAIL]);
  c_drop_tcp :
  cover property (evt[EVT_VDT_DROP_TCP]);
  c_m_axis_stall :
  cover property (m_axis_tvalid && !m_axis_tready);

  // host and mirror rings
  c_alert_ring_full :
  cover property (evt[EVT_HIF_ALERT_DROP]);
  c_mirror_trunc :
  cover property (evt[EVT_HIF_MIRROR_TRUNC]);
  c_mirror_ring_full :
  cover property (evt[EVT_HIF_MIRROR_DROP]);
  c_mirror_busy :
  cover property (evt[EVT_VDT_MIRROR_BUSY]);

  // Copies requested from mw_hif, by verdict row
  logic mirror_sent;

  assign mirror_sent = evt[EVT_VDT_MIRROR] && !evt[EVT_VDT_MIRROR_BUSY];

  c_mirror_copy_pass :
  cover property (mirror_sent && evt[EVT_VDT_PASS]);
  c_mirror_copy_rule :
  cover property (mirror_sent && evt[EVT_VDT_DROP_RULE]);
  c_mirror_copy_parse :
  cover property (mirror_sent && evt[EVT_VDT_DROP_PARSE]);
  c_mirror_desc_err :
  cover property (evt[EVT_HIF_MIRROR_DESC_ERR]);
  c_host_write_err :
  cover property (evt[EVT_HIF_WRITE_ERR]);

endmodule

bind mw_top mw_cover_chk u_mw_cover_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .evt            (all_evt),
    .flw_valid      (flw_dn_valid),
    .flw_ready      (tro_up_ready),
    .flw_type       (flw_dn_type),
    .flw_data       (flw_dn_data),
    .tro_valid      (tro_dn_valid),
    .tro_ready      (anc_up_ready),
    .tro_type       (tro_dn_type),
    .tro_data       (tro_dn_data),
    .anc_valid      (anc_dn_valid),
    .anc_ready      (ver_up_ready),
    .anc_lane_valid (anc_dn_lane_valid),
    .anc_lane       (anc_dn_lane),
    .rul_valid      (rul_dn_valid),
    .rul_ready      (vdt_up_ready),
    .rul_type       (rul_dn_type),
    .rul_data       (rul_dn_data),
    .ev_valid       (vdt_ev_valid),
    .ev_ready       (flw_ev_ready),
    .ev_static_dirty(vdt_ev_static_dirty),
    .m_axis_tvalid  (m_axis_tvalid),
    .m_axis_tready  (m_axis_tready)
);

// Records from mw_prs
module mw_cover_prs_chk (
    input logic          clk,
    input logic          rst_n,
    input logic          dn_valid,
    input logic          dn_ready,
    input logic [   2:0] dn_type,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [1023:0] dn_data
    /* verilator lint_on UNUSEDSIGNAL */
);

  `include "mw_stream.vh"

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic start, finish;
  logic [ ST_PSTAT_W-1:0] pstat;
  logic [EN_STATUS_W-1:0] fstat;

  assign start  = dn_valid && dn_ready && dn_type == REC_START;
  assign finish = dn_valid && dn_ready && dn_type == REC_END;
  assign pstat  = dn_data[ST_PSTAT_LSB+:ST_PSTAT_W];
  assign fstat  = dn_data[EN_STATUS_LSB+:EN_STATUS_W];

  c_pstat_ok :
  cover property (start && pstat == PSTAT_OK);
  c_pstat_nonflow :
  cover property (start && pstat == PSTAT_NONFLOW);
  c_pstat_parse_err :
  cover property (start && pstat == PSTAT_PARSE_ERR);
  c_pstat_hdr_long :
  cover property (start && pstat == PSTAT_HDR_LONG);
  c_fstat_mac_err :
  cover property (finish && fstat == FSTAT_MAC_ERR);
  c_fstat_trunc :
  cover property (finish && fstat == FSTAT_TRUNC);
  c_fstat_oversize :
  cover property (finish && fstat == FSTAT_OVERSIZE);
  c_fstat_runt :
  cover property (finish && fstat == FSTAT_RUNT);

endmodule

bind mw_prs mw_cover_prs_chk u_mw_cover_prs_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .dn_valid(dn_valid),
    .dn_ready(dn_ready),
    .dn_type (dn_type),
    .dn_data (dn_data)
);

// Lookup results from mw_flw
module mw_cover_flw_chk (
    input logic          clk,
    input logic          rst_n,
    input logic          dn_valid,
    input logic          dn_ready,
    input logic [   2:0] dn_type,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [1023:0] dn_data
    /* verilator lint_on UNUSEDSIGNAL */
);

  `include "mw_stream.vh"

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic start;
  logic [ST_FLW_STAT_W-1:0] status;

  assign start  = dn_valid && dn_ready && dn_type == REC_START;
  assign status = dn_data[ST_FLW_STAT_LSB+:ST_FLW_STAT_W];

  c_flow_hit :
  cover property (start && status == FLW_HIT);
  c_flow_filled :
  cover property (start && status == FLW_FILLED);
  c_flow_new :
  cover property (start && status == FLW_NEW);
  c_flow_full :
  cover property (start && status == FLW_FULL);

endmodule

bind mw_flw mw_cover_flw_chk u_mw_cover_flw_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .dn_valid(dn_valid),
    .dn_ready(dn_ready),
    .dn_type (dn_type),
    .dn_data (dn_data)
);

// Hold overflows, timeouts and dropped copies of held bytes of mw_tro by fail mode
module mw_cover_tro_chk (
    input logic          clk,
    input logic          rst_n,
    input logic          up_valid,
    input logic          up_ready,
    input logic [   2:0] up_type,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [1023:0] up_data,
    input logic [   8:0] hold_evt,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [  15:0] fail_mode
);

  `include "mw_stream.vh"

  localparam int HoldOvf = 1;
  localparam int HoldTimeout = 6;
  localparam int HeldDrop = 7;
  localparam int HeldCopy = 8;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // The events do not name a flow, so each is put down to the group of the last START that
  // mw_tro took.
  logic [GROUP_W-1:0] group_q;
  logic closed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) group_q <= '0;
    else if (up_valid && up_ready && up_type == REC_START)
      group_q <= up_data[ST_HDR_GROUP_LSB+:GROUP_W];
  end

  assign closed = fail_mode[group_q];

  c_hold_ovf_open :
  cover property (hold_evt[HoldOvf] && !closed);
  c_hold_ovf_closed :
  cover property (hold_evt[HoldOvf] && closed);
  c_hold_timeout_open :
  cover property (hold_evt[HoldTimeout] && !closed);
  c_hold_timeout_closed :
  cover property (hold_evt[HoldTimeout] && closed);
  c_held_drop :
  cover property (hold_evt[HeldDrop]);
  c_held_copy_open :
  cover property (hold_evt[HeldCopy] && !closed);
  c_held_copy_closed :
  cover property (hold_evt[HeldCopy] && closed);

endmodule

bind mw_tro mw_cover_tro_chk u_mw_cover_tro_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .up_valid (up_valid),
    .up_ready (up_ready),
    .up_type  (up_type),
    .up_data  (up_data),
    .hold_evt (hold_evt),
    .fail_mode(fail_mode)
);

// Interrupts of mw_hif. An interrupt is by count when the records written since the last
// clear reach IRQ_COUNT, and otherwise by timer.
module mw_cover_hif_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [ 1:0] irq_status,
    input logic [ 1:0] irq_ack,
    input logic [15:0] irq_count,
    input logic [15:0] irq_timer,
    input logic [15:0] alert_prod,
    input logic [15:0] mirror_prod,
    input logic        desc_take,
    input logic        desc_error,
    input logic [15:0] desc_size,
    input logic [ 6:0] beats_open,
    input logic [ 6:0] held,
    input logic        mir_reading,
    input logic        mir_burst_open,
    input logic        completion_sent,
    input logic        completion_done
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // A copy into a buffer of 0 bytes
  c_mirror_buffer_empty :
  cover property (desc_take && !desc_error && desc_size == 16'd0);

  // Completions written and not yet answered
  logic [8:0] completions_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) completions_open <= 9'd0;
    else completions_open <= completions_open + 9'(completion_sent) - 9'(completion_done);
  end

  // Set at the first clock edge out of reset. Flops and $past start random in simulation, so
  // without it the first edge of a run could look like a reset taken in mid-copy.
  logic ran;

  initial ran = 1'b0;

  always @(posedge clk) begin
    if (rst_n) ran <= 1'b1;
  end

  // A reset at each step of a copy. The reset is seen in the first cycle it is low, with the
  // step taken from the cycle before.
  c_mirror_reset_read :
  cover property (disable iff (1'b0) !rst_n && ran && $past(rst_n) && $past(beats_open != 7'd0));
  c_mirror_reset_held :
  cover property (disable iff (1'b0) !rst_n && ran && $past(rst_n) && $past(held != 7'd0));
  c_mirror_reset_cells :
  cover property (disable iff (1'b0) !rst_n && ran && $past(rst_n) && $past(mir_reading));
  c_mirror_reset_data :
  cover property (disable iff (1'b0) !rst_n && ran && $past(rst_n) && $past(mir_burst_open));
  c_mirror_reset_completion :
  cover property (disable iff (1'b0) !rst_n && ran && $past(
      rst_n
  ) && $past(
      completions_open != 9'd0
  ));

  logic [15:0] alert_seen_q, mirror_seen_q;
  logic [15:0] alert_since, mirror_since, need;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alert_seen_q  <= 16'd0;
      mirror_seen_q <= 16'd0;
    end else begin
      if (irq_ack[0]) alert_seen_q <= alert_prod;
      if (irq_ack[1]) mirror_seen_q <= mirror_prod;
    end
  end

  assign alert_since = alert_prod - alert_seen_q;
  assign mirror_since = mirror_prod - mirror_seen_q;
  assign need = irq_count == 16'd0 ? 16'd1 : irq_count;

  c_alert_irq_count :
  cover property ($rose(irq_status[0]) && alert_since >= need);
  c_alert_irq_timer :
  cover property ($rose(irq_status[0]) && alert_since < need && irq_timer != 16'd0);
  c_mirror_irq_count :
  cover property ($rose(irq_status[1]) && mirror_since >= need);
  c_mirror_irq_timer :
  cover property ($rose(irq_status[1]) && mirror_since < need && irq_timer != 16'd0);

endmodule

bind mw_hif mw_cover_hif_chk u_mw_cover_hif_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .irq_status     (irq_status),
    .irq_ack        (irq_ack),
    .irq_count      (irq_count),
    .irq_timer      (irq_timer),
    .alert_prod     (alert_prod),
    .mirror_prod    (mirror_prod),
    .desc_take      (u_mirror.desc_ready),
    .desc_error     (u_mirror.mir_desc_error),
    .desc_size      (u_mirror.mir_desc_size),
    .beats_open     (u_fetch.beats_open),
    .held           (u_fetch.fetch_held),
    .mir_reading    (u_mirror.mir_rd_state),
    .mir_burst_open (u_mirror.mir_wr_burst_open),
    .completion_sent(u_mirror.mir_wr_completion_end),
    .completion_done(hif_mir_b_done)
);
