// Verdict per packet, egress in stream order, alerts and evicted contexts
//
// We read the flow's blocked bit and drop sequence at START and decide the
// packet when its END arrives, from the frame status, mw_tro's decision, the
// rule and header-only results and the parse status. Passed frames queue for
// egress, dropped frames for release of their cells, and an alerting packet
// makes one record for mw_hif. EVICT records leave here with our slice added.
module mw_vdt (
    clk,
    rst_n,
    up_valid,
    up_ready,
    up_type,
    up_slot,
    up_flow,
    up_tag,
    up_data,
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
    m_axis_tdata,
    m_axis_tkeep,
    m_axis_tlast,
    m_axis_tuser,
    m_axis_tvalid,
    m_axis_tready,
    ev_valid,
    ev_ready,
    ev_slot,
    ev_flow,
    ev_ctx,
    ev_static_dirty,
    al_valid,
    al_ready,
    al_data,
    mir_valid,
    mir_ready,
    mir_handle,
    mir_len,
    mir_done,
    parse_action,
    fail_mode,
    time_now,
    done_valid,
    done_epoch,
    held_done_valid,
    held_done_epoch,
    held_left_valid,
    init_done,
    evt
);
  parameter integer SLOTS = 8192;

  `include "mw_stream.vh"
  `include "mw_ctx.vh"
  `include "mw_mem_if.vh"

  input wire clk;
  input wire rst_n;

  // Records from mw_rul
  input wire up_valid;
  output wire up_ready;
  input wire [REC_TYPE_W-1:0] up_type;
  input wire [REC_SLOT_W-1:0] up_slot;
  input wire [REC_FLOW_W-1:0] up_flow;
  input wire [REC_TAG_W-1:0] up_tag;
  input wire [REC_DATA_W-1:0] up_data;

  // Egress reads and frees
  output wire pbf_req_valid;
  input wire pbf_req_ready;
  output wire [HANDLE_W-1:0] pbf_req_cell;
  input wire pbf_rsp_valid;
  input wire [PBF_CELL_W-1:0] pbf_rsp_data;
  input wire [HANDLE_W-1:0] pbf_rsp_next;
  output wire free_valid;
  input wire free_ready;
  output wire [HANDLE_W-1:0] free_head;
  output wire [CELLS_W-1:0] free_cells;

  // Switch side
  output wire [511:0] m_axis_tdata;
  output wire [63:0] m_axis_tkeep;
  output wire m_axis_tlast;
  output wire m_axis_tuser;
  output wire m_axis_tvalid;
  input wire m_axis_tready;

  // Evicted contexts to mw_flw
  output wire ev_valid;
  input wire ev_ready;
  output wire [REC_SLOT_W-1:0] ev_slot;
  output wire [REC_FLOW_W-1:0] ev_flow;
  output wire [CTX_W-1:0] ev_ctx;
  output wire ev_static_dirty;

  // Alerts and mirror requests to mw_hif
  output wire al_valid;
  input wire al_ready;
  output wire [511:0] al_data;
  output wire mir_valid;
  input wire mir_ready;
  output wire [HANDLE_W-1:0] mir_handle;
  output wire [LEN_W-1:0] mir_len;
  input wire mir_done;

  input wire parse_action;
  input wire [15:0] fail_mode;
  input wire [63:0] time_now;
  output wire done_valid;
  output wire [EPOCH_W-1:0] done_epoch;
  output wire held_done_valid;
  output wire [EPOCH_W-1:0] held_done_epoch;
  output wire held_left_valid;
  output wire init_done;
  output wire [9:0] evt;

  localparam integer SLOT_W = $clog2(SLOTS);

  // Slice word: blocked, drop sequence and its valid bit, static beat dirty,
  // and the verdicts that split passes carry to the frame's last pass
  localparam integer VS_BLOCKED = 0;
  localparam integer VS_DROP_VALID = 1;
  localparam integer VS_DROP_SEQ = 2;
  localparam integer VS_DIRTY = VS_DROP_SEQ + SEQ_W;
  localparam integer VS_CARRY_MIRROR = VS_DIRTY + 1;
  localparam integer VS_CARRY_RULE = VS_DIRTY + 2;
  localparam integer VS_CARRY_FAIL = VS_DIRTY + 3;
  localparam integer SLICE_W = VS_DIRTY + 4;

  // Payload length as mw_prs writes it
  localparam integer PAY_LEN_W = 17;

  localparam [7:0] PROTO_TCP = 8'd6;
  localparam integer FLAG_SYN = 1;

  // Event bits
  localparam integer EV_PASS = 0;
  localparam integer EV_DROP_RULE = 1;
  localparam integer EV_DROP_BLOCKED = 2;
  localparam integer EV_DROP_FRAME = 3;
  localparam integer EV_DROP_PARSE = 4;
  localparam integer EV_DROP_FAIL = 5;
  localparam integer EV_ALERT = 6;
  localparam integer EV_MIRROR = 7;
  localparam integer EV_DROP_TCP = 8;
  localparam integer EV_MIRROR_BUSY = 9;

  // Release tag: mirror bit, mirror tag and epoch
  localparam integer MIR_DEPTH = 8;
  localparam integer MTAG_W = $clog2(MIR_DEPTH);
  localparam integer TAG_W = 1 + MTAG_W + EPOCH_W;
  localparam integer PASS_W = HANDLE_W + CELLS_W + LEN_W + TAG_W;
  localparam integer DROP_W = HANDLE_W + CELLS_W + TAG_W;
  localparam integer PASS_DEPTH = 8;
  localparam integer DROP_DEPTH = 4;
  localparam integer ALERT_DEPTH = 4;

  integer i;

  // ---------------------------------------------------------------------------
  // Held END, driven by the held-packet hunk. A held packet has no verdict and
  // no egress, so the stamp of a simply held one is finished here. A kept pass
  // (split, or a copy held again) keeps its stamp until the frame's last pass.
  wire vdt_held_done;
  wire vdt_held_left;
  wire [EPOCH_W-1:0] vdt_held_epoch;

  assign held_done_valid = vdt_held_done;
  assign held_left_valid = vdt_held_left;
  assign held_done_epoch = vdt_held_epoch;

  // Frames leave as they came, with no error flag
  assign m_axis_tuser = 1'b0;

  // ---------------------------------------------------------------------------
  // Pipeline: s0 accepts and reads the slot RAM, s1 forwards newer writes,
  // s2 latches the START and decides at END. Every stage moves together
  // unless s2 holds an END whose queues are full or an EVICT that finds the
  // context port busy.

  reg  vdt_running;
  wire vdt_block_s2;
  wire vdt_advance = vdt_running && !vdt_block_s2;
  wire vdt_up_fire = up_valid && vdt_advance;

  assign up_ready  = vdt_advance;
  assign init_done = vdt_running;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vdt_running <= 1'b0;
    end else begin
      vdt_running <= 1'b1;
    end
  end

  // Slot RAM
  wire vdt_up_reads = (up_type == REC_START) || (up_type == REC_EVICT);
  wire vdt_wr_en;
  wire [SLOT_W-1:0] vdt_wr_slot;
  wire [SLICE_W-1:0] vdt_wr_data;

  // Read data follows every write to the slot from the cycle of the read on
  wire [SLICE_W-1:0] vdt_slice_s1;

  mw_slot_ram #(
      .WIDTH (SLICE_W),
      .DEPTH (SLOTS),
      .ADDR_W(SLOT_W)
  ) u_slice (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (vdt_up_fire && vdt_up_reads),
      .rd_addr(up_slot[SLOT_W-1:0]),
      .rd_data(vdt_slice_s1),
      .wr_en  (vdt_wr_en),
      .wr_addr(vdt_wr_slot),
      .wr_data(vdt_wr_data)
  );

  // ---------------------------------------------------------------------------
  // Stage 1: slot RAM data

  reg vdt_valid_s1;
  reg [REC_TYPE_W-1:0] vdt_type_s1;
  reg [REC_SLOT_W-1:0] vdt_slot_s1;
  reg [REC_FLOW_W-1:0] vdt_flow_s1;
  reg [REC_DATA_W-1:0] vdt_data_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vdt_valid_s1 <= 1'b0;
    end else if (vdt_advance) begin
      vdt_valid_s1 <= up_valid;
    end
  end

  always @(posedge clk) begin
    if (vdt_up_fire) begin
      vdt_type_s1 <= up_type;
      vdt_slot_s1 <= up_slot;
      vdt_flow_s1 <= up_flow;
      vdt_data_s1 <= up_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2

  reg vdt_valid_s2;
  reg [REC_TYPE_W-1:0] vdt_type_s2;
  reg [REC_SLOT_W-1:0] vdt_slot_s2;
  reg [REC_FLOW_W-1:0] vdt_flow_s2;
  reg [REC_DATA_W-1:0] vdt_data_s2;
  reg [SLICE_W-1:0] vdt_slice_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vdt_valid_s2 <= 1'b0;
    end else if (vdt_advance) begin
      vdt_valid_s2 <= vdt_valid_s1;
    end
  end

  always @(posedge clk) begin
    if (vdt_advance && vdt_valid_s1) begin
      vdt_type_s2  <= vdt_type_s1;
      vdt_slot_s2  <= vdt_slot_s1;
      vdt_flow_s2  <= vdt_flow_s1;
      vdt_data_s2  <= vdt_data_s1;
      vdt_slice_s2 <= vdt_slice_s1;
    end
  end

  wire vdt_fire_s2 = vdt_valid_s2 && vdt_advance;
  wire vdt_start_s2 = (vdt_type_s2 == REC_START);
  wire vdt_end_s2 = (vdt_type_s2 == REC_END);
  wire vdt_fill_s2 = (vdt_type_s2 == REC_FILL);
  wire vdt_evict_s2 = (vdt_type_s2 == REC_EVICT);

  // START: packet fields kept for the END
  wire [ST_FLW_STAT_W-1:0] vdt_flw_stat = vdt_data_s2[ST_FLW_STAT_LSB+:ST_FLW_STAT_W];
  wire vdt_has_slot = (vdt_flw_stat == FLW_HIT) || (vdt_flw_stat == FLW_FILLED) ||
      (vdt_flw_stat == FLW_NEW);
  wire vdt_tcp = (vdt_data_s2[ST_PROTO_LSB+:8] == PROTO_TCP);
  wire [ST_PSTAT_W-1:0] vdt_pstat = vdt_data_s2[ST_PSTAT_LSB+:ST_PSTAT_W];
  wire [ACT_W-1:0] vdt_ho_act = vdt_data_s2[ST_HO_VALID_LSB] ?
      vdt_data_s2[ST_HO_ACT_LSB+:ACT_W] : {ACT_W{1'b0}};
  wire vdt_scanned = (vdt_data_s2[ST_TRO_ACT_LSB+:ST_TRO_ACT_W] == TRO_SCAN) &&
      (vdt_data_s2[ST_SCAN_LEN_LSB+:LEN_W] != {LEN_W{1'b0}});
  wire vdt_tro_drop = (vdt_data_s2[ST_TRO_ACT_LSB+:ST_TRO_ACT_W] == TRO_DROP);
  wire vdt_tro_held_copy = (vdt_data_s2[ST_TRO_REASON_LSB+:ST_TRO_REASON_W] == TRO_RSN_HELD_COPY);
  wire vdt_tro_held = (vdt_data_s2[ST_TRO_ACT_LSB+:ST_TRO_ACT_W] == TRO_HOLD) ||
      vdt_data_s2[ST_TRO_SPLIT_LSB];

  // Sequence of the first payload byte (a SYN takes one), and of the first new byte
  wire [SEQ_W-1:0] vdt_seq = vdt_data_s2[ST_TCP_SEQ_LSB+:SEQ_W];
  wire [SEQ_W-1:0] vdt_syn = {{(SEQ_W - 1) {1'b0}}, vdt_data_s2[ST_TCP_FLAGS_LSB+FLAG_SYN]};
  wire [SEQ_W-1:0] vdt_scan_off = {{(SEQ_W - LEN_W) {1'b0}}, vdt_data_s2[ST_SCAN_OFF_LSB+:LEN_W]};
  wire [SEQ_W-1:0] vdt_pay_len = {
    {(SEQ_W - PAY_LEN_W) {1'b0}}, vdt_data_s2[ST_PAY_LEN_LSB+:PAY_LEN_W]
  };
  wire [SEQ_W-1:0] vdt_first_new = vdt_seq + vdt_syn + vdt_scan_off;
  wire [SEQ_W-1:0] vdt_drop_dist = vdt_slice_s2[VS_DROP_SEQ+:SEQ_W] - vdt_seq - vdt_syn;
  wire vdt_covers = vdt_tcp && vdt_has_slot && vdt_slice_s2[VS_DROP_VALID] &&
      (vdt_drop_dist < vdt_pay_len);

  reg vdt_pkt_has_slot;
  reg [SLOT_W-1:0] vdt_pkt_slot;
  reg vdt_pkt_tcp;
  reg vdt_pkt_parse_bad;
  reg vdt_pkt_tro_fail;
  reg vdt_pkt_held_copy;
  reg vdt_pkt_held;
  reg vdt_pkt_split;
  reg vdt_pkt_copy;
  reg vdt_pkt_fail_closed;
  reg vdt_pkt_scanned;
  reg vdt_pkt_covers;
  reg vdt_pkt_dirty;
  reg [ACT_W-1:0] vdt_pkt_ho_act;
  reg [SLICE_W-1:0] vdt_pkt_slice;
  reg [EPOCH_W-1:0] vdt_pkt_epoch;
  reg [SEQ_W-1:0] vdt_pkt_first_new;
  reg [KEY_W-1:0] vdt_pkt_key;
  reg [HDR_ID_W-1:0] vdt_pkt_ho_rule;
  reg [SEQ_W-1:0] vdt_pkt_stream_off;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vdt_pkt_has_slot <= 1'b0;
      vdt_pkt_slot <= {SLOT_W{1'b0}};
      vdt_pkt_tcp <= 1'b0;
      vdt_pkt_parse_bad <= 1'b0;
      vdt_pkt_tro_fail <= 1'b0;
      vdt_pkt_held_copy <= 1'b0;
      vdt_pkt_held <= 1'b0;
      vdt_pkt_split <= 1'b0;
      vdt_pkt_copy <= 1'b0;
      vdt_pkt_fail_closed <= 1'b0;
      vdt_pkt_scanned <= 1'b0;
      vdt_pkt_covers <= 1'b0;
      vdt_pkt_dirty <= 1'b0;
      vdt_pkt_ho_act <= {ACT_W{1'b0}};
      vdt_pkt_slice <= {SLICE_W{1'b0}};
      vdt_pkt_epoch <= {EPOCH_W{1'b0}};
    end else if (vdt_fire_s2 && vdt_start_s2) begin
      vdt_pkt_has_slot <= vdt_has_slot;
      vdt_pkt_slot <= vdt_slot_s2[SLOT_W-1:0];
      vdt_pkt_tcp <= vdt_tcp;
      vdt_pkt_parse_bad <= (vdt_pstat == PSTAT_PARSE_ERR) || (vdt_pstat == PSTAT_HDR_LONG);
      vdt_pkt_tro_fail <= vdt_tro_drop && !vdt_tro_held_copy;
      vdt_pkt_held_copy <= vdt_tro_drop && vdt_tro_held_copy;
      vdt_pkt_held <= vdt_tro_held;
      vdt_pkt_split <= vdt_data_s2[ST_TRO_SPLIT_LSB];
      vdt_pkt_copy <= vdt_data_s2[ST_TRO_COPY_LSB];
      vdt_pkt_fail_closed <= fail_mode[vdt_data_s2[ST_HDR_GROUP_LSB+:GROUP_W]];
      vdt_pkt_scanned <= vdt_scanned;
      vdt_pkt_covers <= vdt_covers;
      vdt_pkt_dirty <= vdt_data_s2[ST_NEWFLOW_LSB] || vdt_data_s2[ST_EPOCH_CHG_LSB];
      // The re-injected copy of a split resend is matched by mw_hcl again
      vdt_pkt_ho_act <= vdt_data_s2[ST_TRO_SPLIT_LSB] ? {ACT_W{1'b0}} : vdt_ho_act;
      vdt_pkt_slice <= vdt_has_slot ? vdt_slice_s2 : {SLICE_W{1'b0}};
      vdt_pkt_epoch <= vdt_data_s2[ST_EPOCH_LSB+:EPOCH_W];
    end
  end

  always @(posedge clk) begin
    if (vdt_fire_s2 && vdt_start_s2) begin
      vdt_pkt_first_new <= vdt_first_new;
      vdt_pkt_key <= vdt_data_s2[ST_KEY_LSB+:KEY_W];
      vdt_pkt_ho_rule <= vdt_data_s2[ST_HO_RULE_LSB+:HDR_ID_W];
      vdt_pkt_stream_off <= vdt_data_s2[ST_STREAM_OFF_LSB+:SEQ_W];
    end
  end

  // ---------------------------------------------------------------------------
  // END: verdict, first condition that applies

  wire vdt_good = (vdt_data_s2[EN_STATUS_LSB+:EN_STATUS_W] == FSTAT_GOOD);
  wire [ACT_W-1:0] vdt_rule_act = vdt_data_s2[EN_RUL_VALID_LSB] ?
      vdt_data_s2[EN_RUL_ACT_LSB+:ACT_W] : {ACT_W{1'b0}};

  // Rule verdict code 3 is reserved and counts as pass. The header-only bits
  // are a mask ORed over the matching header rules, so a drop rule and a block
  // rule set both, and the block wins.
  wire [1:0] vdt_rule_verdict = (vdt_rule_act[1:0] == 2'd3) ? VERDICT_PASS : vdt_rule_act[1:0];
  wire [1:0] vdt_ho_verdict = vdt_pkt_ho_act[1] ? VERDICT_BLOCK :
      (vdt_pkt_ho_act[0] ? VERDICT_DROP : VERDICT_PASS);
  wire [1:0] vdt_verdict = (vdt_rule_verdict > vdt_ho_verdict) ? vdt_rule_verdict : vdt_ho_verdict;
  wire vdt_alert_bit = vdt_rule_act[ACT_ALERT_BIT] || vdt_pkt_ho_act[ACT_ALERT_BIT];
  wire vdt_mirror_bit = vdt_rule_act[ACT_MIRROR_BIT] || vdt_pkt_ho_act[ACT_MIRROR_BIT];
  wire [ACT_W-1:0] vdt_action = {vdt_mirror_bit, vdt_alert_bit, vdt_verdict};

  wire vdt_blocked = vdt_pkt_slice[VS_BLOCKED];

  // Verdicts carried from the split passes of this frame
  wire vdt_last_pass = vdt_pkt_copy && !vdt_pkt_held;
  wire vdt_carry_mirror = vdt_last_pass && vdt_pkt_slice[VS_CARRY_MIRROR];
  wire vdt_carry_rule = vdt_last_pass && vdt_pkt_slice[VS_CARRY_RULE];
  wire vdt_carry_fail = vdt_last_pass && vdt_pkt_slice[VS_CARRY_FAIL];

  // Set or chain overflow takes the group's fail mode
  wire vdt_overflow = vdt_data_s2[EN_RUL_SET_OVF_LSB] || vdt_data_s2[EN_VER_CHAIN_OVF_LSB];
  wire vdt_fail_drop = vdt_pkt_tro_fail || (vdt_overflow && vdt_pkt_fail_closed) || vdt_carry_fail;
  reg [8:0] vdt_reason;

  always @* begin
    vdt_reason = 9'd0;
    if (!vdt_good) begin
      vdt_reason[EV_DROP_FRAME] = 1'b1;
    end else if (vdt_pkt_held && !vdt_pkt_split) begin
      // Held: mw_tro moves the frame, and its re-injected copy gets the verdict
      vdt_reason = 9'd0;
    end else if (vdt_blocked) begin
      vdt_reason[EV_DROP_BLOCKED] = 1'b1;
    end else if (vdt_fail_drop) begin
      vdt_reason[EV_DROP_FAIL] = 1'b1;
    end else if (vdt_pkt_held_copy) begin
      vdt_reason[EV_DROP_TCP] = 1'b1;
    end else if (vdt_carry_rule) begin
      // Pass 1 may have saved the drop sequence that this pass now covers
      vdt_reason[EV_DROP_RULE] = 1'b1;
    end else if (vdt_pkt_covers) begin
      vdt_reason[EV_DROP_TCP] = 1'b1;
    end else if (vdt_verdict != VERDICT_PASS) begin
      vdt_reason[EV_DROP_RULE] = 1'b1;
    end else if (vdt_pkt_parse_bad && parse_action) begin
      vdt_reason[EV_DROP_PARSE] = 1'b1;
    end else begin
      vdt_reason[EV_PASS] = 1'b1;
    end
  end

  wire vdt_pass = vdt_reason[EV_PASS];

  // Pass 1 of a split resend is scanned and held. Its verdict makes the alert
  // and the flow's block and drop marks, and its drop and mirror verdicts wait
  // in the slice for the frame's last pass, which is released, counted and
  // mirrored.
  wire vdt_keep = vdt_pkt_held && vdt_good;
  // A held frame lost to a DRAM error at re-injection is dropped like any bad
  // frame, but mw_tro has counted it already (TRO_HELD_ERR)
  wire vdt_lost = (vdt_data_s2[EN_STATUS_LSB+:EN_STATUS_W] == FSTAT_LOST);
  wire [8:0] vdt_counted = (vdt_keep || vdt_lost) ? 9'd0 : vdt_reason;

  // Slice update: block flow, drop sequence, static beat dirty. A bad frame
  // changes only the dirty bit, because mw_flw has already written the key
  // or epoch of the static beat by then.
  // mw_tro has already moved next past a scanned segment that a rule or a
  // fail-closed overflow drops here, so its resend would be trimmed as old and
  // passed. The saved sequence drops the resend instead. mw_tro's own drops
  // are never scanned.
  wire vdt_save_seq = (vdt_reason[EV_DROP_RULE] || vdt_reason[EV_DROP_FAIL]) && vdt_pkt_tcp &&
      vdt_pkt_scanned && !vdt_pkt_slice[VS_DROP_VALID];
  // Frames dropped ahead of the rule verdict make no alert
  wire vdt_verdict_row = vdt_reason[EV_DROP_RULE] || vdt_reason[EV_DROP_PARSE] || vdt_pass;
  reg [SLICE_W-1:0] vdt_end_slice;

  always @* begin
    vdt_end_slice = vdt_pkt_slice;
    vdt_end_slice[VS_DIRTY] = vdt_pkt_slice[VS_DIRTY] || vdt_pkt_dirty ||
        vdt_data_s2[EN_RUL_STATIC_LSB];
    if (vdt_good && !(vdt_pkt_held && !vdt_pkt_split)) begin
      if (vdt_verdict == VERDICT_BLOCK) begin
        vdt_end_slice[VS_BLOCKED] = 1'b1;
      end
      if (vdt_save_seq) begin
        vdt_end_slice[VS_DROP_VALID] = 1'b1;
        vdt_end_slice[VS_DROP_SEQ+:SEQ_W] = vdt_pkt_first_new;
      end
    end

    // Carry: a first split pass starts it afresh, a copy split again adds to
    // it, and a copy that is not kept ends it. Starting afresh drops what a
    // copy lost to a DRAM error left behind.
    if (vdt_good && vdt_pkt_split) begin
      vdt_end_slice[VS_CARRY_MIRROR] = (vdt_pkt_copy && vdt_pkt_slice[VS_CARRY_MIRROR]) ||
          (vdt_verdict_row && vdt_mirror_bit);
      vdt_end_slice[VS_CARRY_RULE] = (vdt_pkt_copy && vdt_pkt_slice[VS_CARRY_RULE]) ||
          vdt_reason[EV_DROP_RULE];
      vdt_end_slice[VS_CARRY_FAIL] = (vdt_pkt_copy && vdt_pkt_slice[VS_CARRY_FAIL]) ||
          vdt_reason[EV_DROP_FAIL];
    end else if (vdt_pkt_copy && !(vdt_good && vdt_pkt_held)) begin
      vdt_end_slice[VS_CARRY_MIRROR] = 1'b0;
      vdt_end_slice[VS_CARRY_RULE]   = 1'b0;
      vdt_end_slice[VS_CARRY_FAIL]   = 1'b0;
    end
  end

  // Alert record: a content rule is named before a header-only rule
  wire vdt_rule_alert = vdt_data_s2[EN_RUL_ALERT_VALID_LSB];
  wire vdt_alert = vdt_verdict_row && (vdt_rule_alert || vdt_pkt_ho_act[ACT_ALERT_BIT]);
  wire vdt_mirror_req = vdt_verdict_row && (vdt_mirror_bit || vdt_carry_mirror) && !vdt_keep;
  wire [31:0] vdt_alert_rule = vdt_rule_alert ?
      {{(32 - RULE_ID_W) {1'b0}}, vdt_data_s2[EN_RUL_ALERT_RULE_LSB+:RULE_ID_W]} :
      {{(32 - HDR_ID_W) {1'b0}}, vdt_pkt_ho_rule};
  wire [127:0] vdt_src_ip = vdt_pkt_key[ST_SRC_IP_LSB-ST_KEY_LSB+:128];
  wire [127:0] vdt_dst_ip = vdt_pkt_key[ST_DST_IP_LSB-ST_KEY_LSB+:128];
  reg [511:0] vdt_record;

  always @* begin
    vdt_record = 512'd0;
    // Addresses in wire byte order, the first byte on the wire at the lowest address
    for (i = 0; i < 16; i = i + 1) begin
      vdt_record[AR_SRC_IP_LSB+8*i+:8] = vdt_src_ip[127-8*i-:8];
      vdt_record[AR_DST_IP_LSB+8*i+:8] = vdt_dst_ip[127-8*i-:8];
    end
    vdt_record[AR_SPORT_LSB+:16] = vdt_pkt_key[ST_SPORT_LSB-ST_KEY_LSB+:16];
    vdt_record[AR_DPORT_LSB+:16] = vdt_pkt_key[ST_DPORT_LSB-ST_KEY_LSB+:16];
    vdt_record[AR_PROTO_LSB+:8] = vdt_pkt_key[ST_PROTO_LSB-ST_KEY_LSB+:8];
    vdt_record[AR_FLAGS_LSB+AR_FLAG_IPV6] = vdt_pkt_key[ST_IPV6_LSB-ST_KEY_LSB];
    vdt_record[AR_FLAGS_LSB+AR_FLAG_HEADER_ONLY] = !vdt_rule_alert;
    vdt_record[AR_FLAGS_LSB+AR_FLAG_PARSE] = vdt_pkt_parse_bad;
    vdt_record[AR_PKT_LEN_LSB+:LEN_W] = vdt_data_s2[EN_FRAME_LEN_LSB+:LEN_W];
    vdt_record[AR_RULE_LSB+:32] = vdt_alert_rule;
    vdt_record[AR_ACTION_LSB+:ACT_W] = vdt_action;
    vdt_record[AR_STREAM_OFF_LSB+:SEQ_W] = vdt_pkt_stream_off;
    vdt_record[AR_TIMESTAMP_LSB+:64] = time_now;
  end

  // ---------------------------------------------------------------------------
  // Queues behind the decision

  wire vdt_pass_room;
  wire vdt_drop_room;
  wire vdt_alert_room;
  wire vdt_mirror_room;
  wire [MTAG_W-1:0] vdt_mirror_tag;
  wire vdt_decide = vdt_fire_s2 && vdt_end_s2;

  // Held at a good END, and left unless the frame is kept
  assign vdt_held_done  = vdt_decide && vdt_pkt_held && vdt_good;
  assign vdt_held_left  = vdt_held_done && !vdt_pkt_split && !vdt_pkt_copy;
  assign vdt_held_epoch = vdt_pkt_epoch;
  reg vdt_ev_valid;

  assign vdt_block_s2 = vdt_valid_s2 &&
      ((vdt_end_s2 && !(vdt_pass_room && vdt_drop_room && vdt_alert_room)) ||
       (vdt_evict_s2 && vdt_ev_valid));

  wire [HANDLE_W-1:0] vdt_handle = vdt_data_s2[EN_HANDLE_LSB+:HANDLE_W];
  wire [CELLS_W-1:0] vdt_cells = vdt_data_s2[EN_CELLS_LSB+:CELLS_W];
  wire [LEN_W-1:0] vdt_frame_len = vdt_data_s2[EN_FRAME_LEN_LSB+:LEN_W];
  // With every mirror tag in use the copy is dropped and counted, so egress
  // never waits for the host
  wire vdt_mirror_take = vdt_mirror_req && vdt_mirror_room;
  wire [TAG_W-1:0] vdt_tag = {vdt_mirror_take, vdt_mirror_tag, vdt_pkt_epoch};

  wire pass_valid;
  wire pass_ready;
  wire [PASS_W-1:0] pass_head;
  wire [3:0] pass_count;
  wire drop_valid;
  wire drop_ready;
  wire [DROP_W-1:0] drop_head;
  wire [2:0] drop_count;
  wire [2:0] alert_count;

  mw_fifo #(
      .WIDTH(PASS_W),
      .DEPTH(PASS_DEPTH),
      .CNT_W(4)
  ) u_pass (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(vdt_decide && vdt_pass && !vdt_keep),
      .wr_ready(vdt_pass_room),
      .wr_data ({vdt_handle, vdt_cells, vdt_frame_len, vdt_tag}),
      .rd_valid(pass_valid),
      .rd_ready(pass_ready),
      .rd_data (pass_head),
      .count   (pass_count)
  );

  mw_fifo #(
      .WIDTH(DROP_W),
      .DEPTH(DROP_DEPTH),
      .CNT_W(3)
  ) u_drop (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(vdt_decide && !vdt_pass && !vdt_keep),
      .wr_ready(vdt_drop_room),
      .wr_data ({vdt_handle, vdt_cells, vdt_tag}),
      .rd_valid(drop_valid),
      .rd_ready(drop_ready),
      .rd_data (drop_head),
      .count   (drop_count)
  );

  // Alert records wait here while mw_hif is busy, and the stream stops only
  // when all four entries are taken.
  mw_fifo #(
      .WIDTH(512),
      .DEPTH(ALERT_DEPTH),
      .CNT_W(3)
  ) u_alert (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(vdt_decide && vdt_alert),
      .wr_ready(vdt_alert_room),
      .wr_data (vdt_record),
      .rd_valid(al_valid),
      .rd_ready(al_ready),
      .rd_data (al_data),
      .count   (alert_count)
  );

  // Mirror requests and the release of mirrored frames
  wire egr_free_valid;
  wire egr_free_ready;
  wire [HANDLE_W-1:0] egr_free_head;
  wire [CELLS_W-1:0] egr_free_cells;
  wire [TAG_W-1:0] egr_free_tag;

  mw_vdt_mirror #(
      .MIR_DEPTH(MIR_DEPTH)
  ) u_mirror (
      .clk       (clk),
      .rst_n     (rst_n),
      .req_valid (vdt_decide && vdt_mirror_take),
      .req_handle(vdt_handle),
      .req_len   (vdt_frame_len),
      .req_room  (vdt_mirror_room),
      .req_tag   (vdt_mirror_tag),
      .mir_valid (mir_valid),
      .mir_ready (mir_ready),
      .mir_handle(mir_handle),
      .mir_len   (mir_len),
      .mir_done  (mir_done),
      .egr_valid (egr_free_valid),
      .egr_ready (egr_free_ready),
      .egr_head  (egr_free_head),
      .egr_cells (egr_free_cells),
      .egr_tag   (egr_free_tag),
      .free_valid(free_valid),
      .free_ready(free_ready),
      .free_head (free_head),
      .free_cells(free_cells),
      .done_valid(done_valid),
      .done_epoch(done_epoch)
  );

  mw_vdt_egress #(
      .TAG_W(TAG_W)
  ) u_egress (
      .clk          (clk),
      .rst_n        (rst_n),
      .pass_valid   (pass_valid),
      .pass_ready   (pass_ready),
      .pass_handle  (pass_head[PASS_W-1-:HANDLE_W]),
      .pass_cells   (pass_head[LEN_W+TAG_W+:CELLS_W]),
      .pass_len     (pass_head[TAG_W+:LEN_W]),
      .pass_tag     (pass_head[TAG_W-1:0]),
      .drop_valid   (drop_valid),
      .drop_ready   (drop_ready),
      .drop_handle  (drop_head[DROP_W-1-:HANDLE_W]),
      .drop_cells   (drop_head[TAG_W+:CELLS_W]),
      .drop_tag     (drop_head[TAG_W-1:0]),
      .pbf_req_valid(pbf_req_valid),
      .pbf_req_ready(pbf_req_ready),
      .pbf_req_cell (pbf_req_cell),
      .pbf_rsp_valid(pbf_rsp_valid),
      .pbf_rsp_data (pbf_rsp_data),
      .pbf_rsp_next (pbf_rsp_next),
      .free_valid   (egr_free_valid),
      .free_ready   (egr_free_ready),
      .free_head    (egr_free_head),
      .free_cells   (egr_free_cells),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .free_tag     (egr_free_tag)
  );

  // ---------------------------------------------------------------------------
  // Slot writes: END updates, FILL loads, EVICT clears

  wire [SLICE_W-1:0] vdt_fill_slice = {
    4'd0,
    vdt_data_s2[CX_DROP_SEQ_LSB+:SEQ_W],
    vdt_data_s2[CX_DROP_SEQ_VALID_LSB],
    vdt_data_s2[CX_BLOCKED_LSB]
  };

  assign vdt_wr_en = (vdt_decide && vdt_pkt_has_slot) ||
      (vdt_fire_s2 && (vdt_fill_s2 || vdt_evict_s2));
  assign vdt_wr_slot = vdt_end_s2 ? vdt_pkt_slot : vdt_slot_s2[SLOT_W-1:0];
  assign vdt_wr_data = vdt_end_s2 ? vdt_end_slice :
      (vdt_fill_s2 ? vdt_fill_slice : {SLICE_W{1'b0}});

  // EVICT: the whole context back to mw_flw
  reg [REC_SLOT_W-1:0] vdt_ev_slot;
  reg [REC_FLOW_W-1:0] vdt_ev_flow;
  reg [CTX_W-1:0] vdt_ev_ctx;
  reg vdt_ev_dirty;
  reg [CTX_W-1:0] vdt_evict_ctx;

  always @* begin
    vdt_evict_ctx = vdt_data_s2;
    vdt_evict_ctx[CX_BLOCKED_LSB] = vdt_slice_s2[VS_BLOCKED];
    vdt_evict_ctx[CX_DROP_SEQ_VALID_LSB] = vdt_slice_s2[VS_DROP_VALID];
    vdt_evict_ctx[CX_DROP_SEQ_LSB+:SEQ_W] = vdt_slice_s2[VS_DROP_SEQ+:SEQ_W];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vdt_ev_valid <= 1'b0;
      vdt_ev_dirty <= 1'b0;
    end else if (vdt_fire_s2 && vdt_evict_s2) begin
      vdt_ev_valid <= 1'b1;
      vdt_ev_dirty <= vdt_slice_s2[VS_DIRTY];
    end else if (ev_ready) begin
      vdt_ev_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (vdt_fire_s2 && vdt_evict_s2) begin
      vdt_ev_slot <= vdt_slot_s2;
      vdt_ev_flow <= vdt_flow_s2;
      vdt_ev_ctx  <= vdt_evict_ctx;
    end
  end

  assign ev_valid = vdt_ev_valid;
  assign ev_slot = vdt_ev_slot;
  assign ev_flow = vdt_ev_flow;
  assign ev_ctx = vdt_ev_ctx;
  assign ev_static_dirty = vdt_ev_dirty;

  // ---------------------------------------------------------------------------
  // Events

  reg [9:0] vdt_evt;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vdt_evt <= 10'd0;
    end else begin
      vdt_evt <= 10'd0;
      if (vdt_decide) begin
        vdt_evt <= {1'b0, vdt_counted};
        vdt_evt[EV_ALERT] <= vdt_alert;
        vdt_evt[EV_MIRROR] <= vdt_mirror_req;
        vdt_evt[EV_MIRROR_BUSY] <= vdt_mirror_req && !vdt_mirror_room;
      end
    end
  end

  assign evt = vdt_evt;

  // Unused inputs: the tag ends here, and occupancies are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire vdt_unused = &{1'b0, up_tag, pass_count, drop_count, alert_count};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
