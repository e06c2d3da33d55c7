// Cover points of the test plan, counted at the unit boundaries of mw_top

// Only a few fields of each record are counted
/* verilator lint_off UNUSEDSIGNAL */
module mw_cover_chk (
    input logic clk,
    input logic rst_n,

    input logic [127:0] evt,
    input logic [ 15:0] fail_mode,

    input logic          prs_valid,
    input logic          prs_ready,
    input logic [   2:0] prs_type,
    input logic [1023:0] prs_data,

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
    input logic m_axis_tready,

    input logic [ 1:0] irq_status,
    input logic [ 1:0] irq_ack,
    input logic [15:0] irq_count,
    input logic [15:0] irq_timer,
    input logic [15:0] alert_prod,
    input logic [15:0] mirror_prod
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
  logic prs_start, prs_end, flw_start, tro_start, rul_end;
  logic [ST_PSTAT_W-1:0] prs_pstat;
  logic [EN_STATUS_W-1:0] prs_fstat;
  logic [ST_FLW_STAT_W-1:0] flw_stat;
  logic flw_tcp, tro_tcp;
  logic [ST_TRO_ACT_W-1:0] tro_act;
  logic [1:0] rul_verdict;

  assign prs_start = prs_valid && prs_ready && prs_type == REC_START;
  assign prs_end = prs_valid && prs_ready && prs_type == REC_END;
  assign prs_pstat = prs_data[ST_PSTAT_LSB+:ST_PSTAT_W];
  assign prs_fstat = prs_data[EN_STATUS_LSB+:EN_STATUS_W];

  assign flw_start = flw_valid && flw_ready && flw_type == REC_START;
  assign flw_stat = flw_data[ST_FLW_STAT_LSB+:ST_FLW_STAT_W];
  assign flw_tcp = flw_data[ST_IP_VALID_LSB] && flw_data[ST_PROTO_LSB+:8] == ProtoTcp;

  assign tro_start = tro_valid && tro_ready && tro_type == REC_START;
  assign tro_act = tro_data[ST_TRO_ACT_LSB+:ST_TRO_ACT_W];
  assign tro_tcp = tro_data[ST_IP_VALID_LSB] && tro_data[ST_PROTO_LSB+:8] == ProtoTcp;

  assign rul_end = rul_valid && rul_ready && rul_type == REC_END && rul_data[EN_RUL_VALID_LSB];
  assign rul_verdict = rul_data[EN_RUL_ACT_LSB+:2];

  // parse
  c_pstat_ok :
  cover property (prs_start && prs_pstat == PSTAT_OK);
  c_pstat_nonflow :
  cover property (prs_start && prs_pstat == PSTAT_NONFLOW);
  c_pstat_parse_err :
  cover property (prs_start && prs_pstat == PSTAT_PARSE_ERR);
  c_pstat_hdr_long :
  cover property (prs_start && prs_pstat == PSTAT_HDR_LONG);
  c_fstat_mac_err :
  cover property (prs_end && prs_fstat == FSTAT_MAC_ERR);
  c_fstat_trunc :
  cover property (prs_end && prs_fstat == FSTAT_TRUNC);
  c_fstat_oversize :
  cover property (prs_end && prs_fstat == FSTAT_OVERSIZE);
  c_fstat_runt :
  cover property (prs_end && prs_fstat == FSTAT_RUNT);

  // flow
  c_flow_hit :
  cover property (flw_start && flw_stat == FLW_HIT);
  c_flow_filled :
  cover property (flw_start && flw_stat == FLW_FILLED);
  c_flow_new :
  cover property (flw_start && flw_stat == FLW_NEW);
  c_flow_full :
  cover property (flw_start && flw_stat == FLW_FULL);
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

  // A fail mode counts only while every group has it, because the event does not say
  // which group's flow took it.
  c_hold_ovf_open :
  cover property (evt[EVT_TRO_HOLD_OVF] && fail_mode == 16'h0000);
  c_hold_ovf_closed :
  cover property (evt[EVT_TRO_HOLD_OVF] && fail_mode == 16'hffff);
  c_hold_timeout_open :
  cover property (evt[EVT_TRO_HOLD_TIMEOUT] && fail_mode == 16'h0000);
  c_hold_timeout_closed :
  cover property (evt[EVT_TRO_HOLD_TIMEOUT] && fail_mode == 16'hffff);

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

  // host and mirror rings. An interrupt is by count when the records written since the
  // last clear reach IRQ_COUNT, and otherwise by timer.
  logic [15:0] alert_seen_q, mirror_seen_q;
  logic [15:0] alert_since, mirror_since, irq_need;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alert_seen_q  <= 16'd0;
      mirror_seen_q <= 16'd0;
    end else begin
      if (irq_ack[IRQ_ALERT]) alert_seen_q <= alert_prod;
      if (irq_ack[IRQ_MIRROR]) mirror_seen_q <= mirror_prod;
    end
  end

  assign alert_since = alert_prod - alert_seen_q;
  assign mirror_since = mirror_prod - mirror_seen_q;
  assign irq_need = irq_count == 16'd0 ? 16'd1 : irq_count;

  c_alert_ring_full :
  cover property (evt[EVT_HIF_ALERT_DROP]);
  c_alert_irq_count :
  cover property ($rose(irq_status[IRQ_ALERT]) && alert_since >= irq_need);
  c_alert_irq_timer :
  cover property ($rose(irq_status[IRQ_ALERT]) && alert_since < irq_need && irq_timer != 16'd0);
  c_mirror_trunc :
  cover property (evt[EVT_HIF_MIRROR_TRUNC]);
  c_mirror_ring_full :
  cover property (evt[EVT_HIF_MIRROR_DROP]);
  c_mirror_busy :
  cover property (evt[EVT_VDT_MIRROR_BUSY]);
  c_mirror_desc_err :
  cover property (evt[EVT_HIF_MIRROR_DESC_ERR]);
  c_host_write_err :
  cover property (evt[EVT_HIF_WRITE_ERR]);
  c_mirror_irq_count :
  cover property ($rose(irq_status[IRQ_MIRROR]) && mirror_since >= irq_need);
  c_mirror_irq_timer :
  cover property ($rose(irq_status[IRQ_MIRROR]) && mirror_since < irq_need && irq_timer != 16'd0);

endmodule

bind mw_top mw_cover_chk u_mw_cover_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .evt            (all_evt),
    .fail_mode      (csr_fail_mode),
    .prs_valid      (prs_dn_valid),
    .prs_ready      (hcl_up_ready),
    .prs_type       (prs_dn_type),
    .prs_data       (prs_dn_data),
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
    .m_axis_tready  (m_axis_tready),
    .irq_status     (hif_irq_status),
    .irq_ack        (csr_irq_ack),
    .irq_count      (csr_irq_count),
    .irq_timer      (csr_irq_timer),
    .alert_prod     (hif_alert_prod),
    .mirror_prod    (hif_mirror_prod)
);
