// TCP ordering: per-flow sequence tracking and the scan range of each segment
//
// We read the flow's TCP slice at START, compare the segment with the next
// sequence number and write the decision and the scan range into the START
// record. The new slice waits in a register for the packet's END and is
// written back only when the frame is good, so a bad frame leaves no trace.
// Held segments are not built, so a segment beyond the next sequence number
// takes its rule group's fail mode at once.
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
    drain_valid,
    drain_kind,
    drain_slot,
    drain_flow,
    flush_valid,
    flush_ready,
    flush_flow,
    flush_kind,
    held_base,
    fail_mode,
    hold_timeout,
    tick,
    init_done,
    evt
);
  parameter integer SLOTS = 8192;

  `include "mw_stream.vh"
  `include "mw_ctx.vh"
  `include "mw_mem_if.vh"

  localparam integer SLOT_W = $clog2(SLOTS);

  // Slice word: TCP fields as in the context, then the held fields
  localparam integer TCP_LSB = CX_TCP_STATE_LSB;
  localparam integer TCP_W = CX_ANOM_LSB + 1 - CX_TCP_STATE_LSB;
  localparam integer HOLD_LSB = CX_HELD_VALID_LSB;
  localparam integer HOLD_W = CX_HELD_CNT_LSB + CX_HELD_CNT_W - CX_HELD_VALID_LSB;
  localparam integer SLICE_W = TCP_W + HOLD_W;
  localparam integer SL_STATE = CX_TCP_STATE_LSB - TCP_LSB;
  localparam integer SL_SEQ_VALID = CX_SEQ_VALID_LSB - TCP_LSB;
  localparam integer SL_NEXT = CX_NEXT_SEQ_LSB - TCP_LSB;
  localparam integer SL_BASE = CX_BASE_SEQ_LSB - TCP_LSB;
  localparam integer SL_ANOM = CX_ANOM_LSB - TCP_LSB;

  // Payload length as mw_prs writes it; a good frame never needs more than LEN_W bits
  localparam integer PAY_LEN_W = 17;

  localparam [7:0] PROTO_TCP = 8'd6;
  localparam integer FLAG_FIN = 0;
  localparam integer FLAG_SYN = 1;
  localparam integer FLAG_RST = 2;

  // Event bits
  localparam integer EV_INORDER = 0;
  localparam integer EV_RETRANS = 1;
  localparam integer EV_ANOMALY = 2;
  localparam integer EV_OOO = 3;
  localparam integer EV_FAIL_OPEN = 4;
  localparam integer EV_FAIL_CLOSED = 5;
  localparam integer EV_RST = 6;

  localparam integer REC_W = REC_TYPE_W + REC_SLOT_W + REC_FLOW_W + REC_TAG_W + REC_DATA_W;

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

  // Draining flows and flushes to mw_flw
  output wire drain_valid;
  output wire [DRAIN_KIND_W-1:0] drain_kind;
  output wire [REC_SLOT_W-1:0] drain_slot;
  output wire [REC_FLOW_W-1:0] drain_flow;
  output wire flush_valid;
  input wire flush_ready;
  output wire [REC_FLOW_W-1:0] flush_flow;
  output wire [FL_KIND_W-1:0] flush_kind;

  // Configuration
  input wire [DRAM_ADDR_W-1:0] held_base;
  input wire [15:0] fail_mode;
  input wire [15:0] hold_timeout;
  input wire [15:0] tick;

  output wire init_done;
  output wire [7:0] evt;

  // ---------------------------------------------------------------------------
  // Held-segment ports, idle until held segments are built

  assign mem_rd_valid = 1'b0;
  assign mem_rd_addr = {DRAM_ADDR_W{1'b0}};
  assign mem_rd_len = {MEM_LEN_W{1'b0}};
  assign mem_rd_tag = {MEM_TAG_W{1'b0}};
  assign mem_rdat_free = 1'b0;
  assign mem_wr_valid = 1'b0;
  assign mem_wr_addr = {DRAM_ADDR_W{1'b0}};
  assign mem_wr_len = {MEM_LEN_W{1'b0}};
  assign mem_wr_tag = {MEM_TAG_W{1'b0}};
  assign mem_wdat_valid = 1'b0;
  assign mem_wdat_data = {DRAM_DATA_W{1'b0}};
  assign mem_wdat_last = 1'b0;
  assign pbf_req_valid = 1'b0;
  assign pbf_req_cell = {HANDLE_W{1'b0}};
  assign free_valid = 1'b0;
  assign free_head = {HANDLE_W{1'b0}};
  assign free_cells = {CELLS_W{1'b0}};
  assign rij_valid = 1'b0;
  assign rij_data = 512'd0;
  assign rij_keep = 64'd0;
  assign rij_last = 1'b0;
  assign drain_valid = 1'b0;
  assign drain_kind = DRAIN_PASS;
  assign drain_slot = {REC_SLOT_W{1'b0}};
  assign drain_flow = {REC_FLOW_W{1'b0}};
  assign flush_valid = 1'b0;
  assign flush_flow = {REC_FLOW_W{1'b0}};
  assign flush_kind = {FL_KIND_W{1'b0}};

  // Inputs of the held-segment path, read once it is built
  /* verilator lint_off UNUSEDSIGNAL */
  wire tro_unused = &{
    1'b0,
    mem_rd_ready,
    mem_rdat_valid,
    mem_rdat_data,
    mem_rdat_tag,
    mem_rdat_last,
    mem_rdat_err,
    mem_wr_ready,
    mem_wdat_ready,
    mem_b_valid,
    mem_b_tag,
    mem_b_err,
    pbf_req_ready,
    pbf_rsp_valid,
    pbf_rsp_data,
    pbf_rsp_next,
    free_ready,
    rij_ready,
    flush_ready,
    held_base,
    hold_timeout,
    tick
  };
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Pipeline: s0 accepts and reads the slot RAM, s1 and s2 forward newer
  // writes, s2 does the sequence arithmetic, s3 decides and writes back.
  // Every stage moves together when the output skid buffer has room.

  reg tro_running;
  wire tro_out_ready;
  wire tro_advance = tro_out_ready;
  wire tro_up_fire = up_valid && tro_advance;

  assign up_ready  = tro_advance;
  assign init_done = tro_running;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tro_running <= 1'b0;
    end else begin
      tro_running <= 1'b1;
    end
  end

  // Slot RAM and its write port
  wire tro_up_reads = (up_type == REC_START) || (up_type == REC_EVICT);
  wire [SLICE_W-1:0] tro_slice_s1;
  wire tro_wr_en;
  wire [SLOT_W-1:0] tro_wr_slot;
  wire [SLICE_W-1:0] tro_wr_data;

  mw_slot_ram #(
      .WIDTH (SLICE_W),
      .DEPTH (SLOTS),
      .ADDR_W(SLOT_W)
  ) u_slice (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (tro_up_fire && tro_up_reads),
      .rd_addr(up_slot[SLOT_W-1:0]),
      .rd_data(tro_slice_s1),
      .wr_en  (tro_wr_en),
      .wr_addr(tro_wr_slot),
      .wr_data(tro_wr_data)
  );

  // ---------------------------------------------------------------------------
  // Stage 1: slice with forwarding

  reg tro_valid_s1;
  reg [REC_TYPE_W-1:0] tro_type_s1;
  reg [REC_SLOT_W-1:0] tro_slot_s1;
  reg [REC_FLOW_W-1:0] tro_flow_s1;
  reg [REC_TAG_W-1:0] tro_tag_s1;
  reg [REC_DATA_W-1:0] tro_data_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tro_valid_s1 <= 1'b0;
    end else if (tro_advance) begin
      tro_valid_s1 <= up_valid;
    end
  end

  always @(posedge clk) begin
    if (tro_up_fire) begin
      tro_type_s1 <= up_type;
      tro_slot_s1 <= up_slot;
      tro_flow_s1 <= up_flow;
      tro_tag_s1  <= up_tag;
      tro_data_s1 <= up_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: sequence arithmetic

  reg tro_valid_s2;
  reg [REC_TYPE_W-1:0] tro_type_s2;
  reg [REC_SLOT_W-1:0] tro_slot_s2;
  reg [REC_FLOW_W-1:0] tro_flow_s2;
  reg [REC_TAG_W-1:0] tro_tag_s2;
  reg [REC_DATA_W-1:0] tro_data_s2;
  reg [SLICE_W-1:0] tro_slice_reg_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tro_valid_s2 <= 1'b0;
    end else if (tro_advance) begin
      tro_valid_s2 <= tro_valid_s1;
    end
  end

  always @(posedge clk) begin
    if (tro_advance && tro_valid_s1) begin
      tro_type_s2 <= tro_type_s1;
      tro_slot_s2 <= tro_slot_s1;
      tro_flow_s2 <= tro_flow_s1;
      tro_tag_s2 <= tro_tag_s1;
      tro_data_s2 <= tro_data_s1;
      tro_slice_reg_s2 <= tro_slice_s1;
    end
  end

  // The record one ahead may write this slot in this very cycle
  wire [SLICE_W-1:0] tro_slice_s2 =
      (tro_wr_en && (tro_wr_slot == tro_slot_s2[SLOT_W-1:0])) ? tro_wr_data : tro_slice_reg_s2;

  wire [SEQ_W-1:0] tro_seq_s2 = tro_data_s2[ST_TCP_SEQ_LSB+:SEQ_W];
  wire [SEQ_W-1:0] tro_syn_s2 = {{(SEQ_W - 1) {1'b0}}, tro_data_s2[ST_TCP_FLAGS_LSB+FLAG_SYN]};
  wire [SEQ_W-1:0] tro_fin_s2 = {{(SEQ_W - 1) {1'b0}}, tro_data_s2[ST_TCP_FLAGS_LSB+FLAG_FIN]};
  wire [SEQ_W-1:0] tro_len_s2 = {{(SEQ_W - LEN_W) {1'b0}}, tro_data_s2[ST_PAY_LEN_LSB+:LEN_W]};
  wire [SEQ_W-1:0] tro_next_s2 = tro_slice_s2[SL_NEXT+:SEQ_W];
  wire [SEQ_W-1:0] tro_base_s2 = tro_slice_s2[SL_BASE+:SEQ_W];
  wire tro_init_s2 = !tro_slice_s2[SL_SEQ_VALID] || tro_data_s2[ST_NEWFLOW_LSB];

  // Segment start and end against the next sequence number, modulo 2^32
  wire [SEQ_W-1:0] tro_first_s2 = tro_seq_s2 + tro_syn_s2;
  wire [SEQ_W-1:0] tro_start_diff_s2 = tro_seq_s2 + tro_syn_s2 - tro_next_s2;
  wire [SEQ_W-1:0] tro_end_diff_s2 = tro_seq_s2 + tro_syn_s2 + tro_len_s2 - tro_next_s2;
  wire [SEQ_W-1:0] tro_first_off_s2 = tro_seq_s2 + tro_syn_s2 - tro_base_s2;
  wire [SEQ_W-1:0] tro_next_off_s2 = tro_next_s2 - tro_base_s2;
  wire [SEQ_W-1:0] tro_new_next_s2 = tro_seq_s2 + tro_syn_s2 + tro_len_s2 + tro_fin_s2;

  // ---------------------------------------------------------------------------
  // Stage 3: decision, START fields, write-back

  reg tro_valid_s3;
  reg [REC_TYPE_W-1:0] tro_type_s3;
  reg [REC_SLOT_W-1:0] tro_slot_s3;
  reg [REC_FLOW_W-1:0] tro_flow_s3;
  reg [REC_TAG_W-1:0] tro_tag_s3;
  reg [REC_DATA_W-1:0] tro_data_s3;
  reg [SLICE_W-1:0] tro_slice_s3;
  reg tro_init_s3;
  reg [SEQ_W-1:0] tro_first_s3;
  reg [SEQ_W-1:0] tro_start_diff_s3;
  reg [SEQ_W-1:0] tro_end_diff_s3;
  reg [SEQ_W-1:0] tro_first_off_s3;
  reg [SEQ_W-1:0] tro_next_off_s3;
  reg [SEQ_W-1:0] tro_new_next_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tro_valid_s3 <= 1'b0;
    end else if (tro_advance) begin
      tro_valid_s3 <= tro_valid_s2;
    end
  end

  always @(posedge clk) begin
    if (tro_advance && tro_valid_s2) begin
      tro_type_s3 <= tro_type_s2;
      tro_slot_s3 <= tro_slot_s2;
      tro_flow_s3 <= tro_flow_s2;
      tro_tag_s3 <= tro_tag_s2;
      tro_data_s3 <= tro_data_s2;
      tro_slice_s3 <= tro_slice_s2;
      tro_init_s3 <= tro_init_s2;
      tro_first_s3 <= tro_first_s2;
      tro_start_diff_s3 <= tro_start_diff_s2;
      tro_end_diff_s3 <= tro_end_diff_s2;
      tro_first_off_s3 <= tro_first_off_s2;
      tro_next_off_s3 <= tro_next_off_s2;
      tro_new_next_s3 <= tro_new_next_s2;
    end
  end

  wire tro_fire_s3 = tro_valid_s3 && tro_advance;
  wire tro_start_s3 = (tro_type_s3 == REC_START);
  wire tro_end_s3 = (tro_type_s3 == REC_END);
  wire tro_fill_s3 = (tro_type_s3 == REC_FILL);
  wire tro_evict_s3 = (tro_type_s3 == REC_EVICT);

  // Packet fields
  wire [ST_FLW_STAT_W-1:0] tro_flw_stat = tro_data_s3[ST_FLW_STAT_LSB+:ST_FLW_STAT_W];
  wire tro_has_slot = (tro_flw_stat == FLW_HIT) || (tro_flw_stat == FLW_FILLED) ||
      (tro_flw_stat == FLW_NEW);
  wire tro_no_context = (tro_flw_stat == FLW_FULL) || (tro_flw_stat == FLW_DRAM_ERR);
  wire tro_tcp = (tro_data_s3[ST_PROTO_LSB+:8] == PROTO_TCP);
  wire [LEN_W-1:0] tro_len = tro_data_s3[ST_PAY_LEN_LSB+:LEN_W];
  wire tro_len_big = (tro_data_s3[ST_PAY_LEN_LSB+LEN_W+:PAY_LEN_W-LEN_W] != {(PAY_LEN_W - LEN_W) {1'b0}});
  wire tro_empty = (tro_len == {LEN_W{1'b0}});
  wire [GROUP_W-1:0] tro_group = tro_data_s3[ST_HDR_GROUP_LSB+:GROUP_W];
  wire tro_closed = fail_mode[tro_group];
  wire tro_fin = tro_data_s3[ST_TCP_FLAGS_LSB+FLAG_FIN];
  wire tro_syn = tro_data_s3[ST_TCP_FLAGS_LSB+FLAG_SYN];
  wire tro_rst = tro_data_s3[ST_TCP_FLAGS_LSB+FLAG_RST];

  // Segment classes. The first segment of a flow is in order by definition.
  wire tro_in_order = tro_init_s3 || (tro_start_diff_s3 == {SEQ_W{1'b0}});
  wire tro_behind = !tro_init_s3 && tro_start_diff_s3[SEQ_W-1];
  wire tro_end_after = !tro_end_diff_s3[SEQ_W-1] && (tro_end_diff_s3 != {SEQ_W{1'b0}});
  wire tro_overlap = tro_behind && tro_end_after;
  wire tro_old = tro_behind && !tro_end_after;
  wire [LEN_W-1:0] tro_trim = {LEN_W{1'b0}} - tro_start_diff_s3[LEN_W-1:0];

  // Current slice, with the first segment's base
  wire [CX_TCP_STATE_W-1:0] tro_state = tro_slice_s3[SL_STATE+:CX_TCP_STATE_W];
  wire [SEQ_W-1:0] tro_base = tro_init_s3 ? tro_first_s3 : tro_slice_s3[SL_BASE+:SEQ_W];
  wire [SEQ_W-1:0] tro_next = tro_init_s3 ? tro_first_s3 : tro_slice_s3[SL_NEXT+:SEQ_W];
  wire [SEQ_W-1:0] tro_first_off = tro_init_s3 ? {SEQ_W{1'b0}} : tro_first_off_s3;

  reg [ST_TRO_ACT_W-1:0] tro_act;
  reg [ST_TRO_REASON_W-1:0] tro_reason;
  reg tro_disc;
  reg tro_anom;
  reg [LEN_W-1:0] tro_scan_off;
  reg [LEN_W-1:0] tro_scan_len;
  reg [SEQ_W-1:0] tro_stream_off;
  reg tro_advance_next;
  reg tro_commit;
  reg [6:0] tro_events;

  always @* begin
    tro_act = TRO_NOSCAN;
    tro_reason = TRO_RSN_NONE;
    tro_disc = 1'b0;
    tro_anom = 1'b0;
    tro_scan_off = {LEN_W{1'b0}};
    tro_scan_len = {LEN_W{1'b0}};
    tro_stream_off = {SEQ_W{1'b0}};
    tro_advance_next = 1'b0;
    tro_commit = 1'b0;
    tro_events = 7'd0;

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
      end else if (tro_in_order) begin
        tro_act = TRO_SCAN;
        tro_scan_len = tro_len;
        tro_stream_off = tro_first_off;
        tro_advance_next = 1'b1;
        tro_events[EV_INORDER] = 1'b1;
      end else if (tro_overlap) begin
        tro_act = TRO_SCAN;
        tro_anom = 1'b1;
        tro_scan_off = tro_trim;
        tro_scan_len = tro_end_diff_s3[LEN_W-1:0];
        tro_stream_off = tro_next_off_s3;
        tro_advance_next = 1'b1;
        tro_events[EV_ANOMALY] = 1'b1;
      end else if (tro_old) begin
        tro_events[EV_RETRANS] = 1'b1;
      end else if (tro_closed) begin
        // Gap, fail closed: dropped and no state change
        tro_act = TRO_DROP;
        tro_reason = TRO_RSN_OOO;
        tro_commit = 1'b0;
        tro_events[EV_OOO] = 1'b1;
        tro_events[EV_FAIL_CLOSED] = 1'b1;
      end else begin
        // Gap, fail open: skip to the segment
        tro_act = TRO_SCAN;
        tro_disc = 1'b1;
        tro_scan_len = tro_len;
        tro_stream_off = tro_first_off;
        tro_advance_next = 1'b1;
        tro_events[EV_OOO] = 1'b1;
        tro_events[EV_FAIL_OPEN] = 1'b1;
      end
    end
  end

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

  reg [SLICE_W-1:0] tro_new_slice;

  always @* begin
    tro_new_slice = tro_slice_s3;
    tro_new_slice[SL_STATE+:CX_TCP_STATE_W] = tro_new_state;
    tro_new_slice[SL_SEQ_VALID] = 1'b1;
    tro_new_slice[SL_BASE+:SEQ_W] = tro_base;
    tro_new_slice[SL_NEXT+:SEQ_W] = tro_advance_next ? tro_new_next_s3 : tro_next;
    tro_new_slice[SL_ANOM] = tro_slice_s3[SL_ANOM] || tro_anom;
  end

  // Pending change of the packet in flight, applied at a good END
  reg tro_pend_valid;
  reg [SLOT_W-1:0] tro_pend_slot;
  reg [SLICE_W-1:0] tro_pend_slice;
  reg [6:0] tro_pend_events;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tro_pend_valid  <= 1'b0;
      tro_pend_slot   <= {SLOT_W{1'b0}};
      tro_pend_events <= 7'd0;
    end else if (tro_fire_s3 && tro_start_s3) begin
      tro_pend_valid  <= tro_commit;
      tro_pend_slot   <= tro_slot_s3[SLOT_W-1:0];
      tro_pend_events <= tro_events;
    end
  end

  always @(posedge clk) begin
    if (tro_fire_s3 && tro_start_s3) begin
      tro_pend_slice <= tro_new_slice;
    end
  end

  wire tro_good_end = tro_fire_s3 && tro_end_s3 &&
      (tro_data_s3[EN_STATUS_LSB+:EN_STATUS_W] == FSTAT_GOOD);

  // Writes: a good END commits, FILL loads, EVICT clears the slot
  wire [SLICE_W-1:0] tro_fill_slice = {tro_data_s3[HOLD_LSB+:HOLD_W], tro_data_s3[TCP_LSB+:TCP_W]};

  assign tro_wr_en = (tro_good_end && tro_pend_valid) ||
      (tro_fire_s3 && (tro_fill_s3 || tro_evict_s3));
  assign tro_wr_slot = tro_end_s3 ? tro_pend_slot : tro_slot_s3[SLOT_W-1:0];
  assign tro_wr_data = tro_end_s3 ? tro_pend_slice :
      (tro_fill_s3 ? tro_fill_slice : {SLICE_W{1'b0}});

  // Events of a packet count at its good END
  reg [7:0] tro_evt;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tro_evt <= 8'd0;
    end else begin
      tro_evt <= {1'b0, tro_good_end ? tro_pend_events : 7'd0};
    end
  end

  assign evt = tro_evt;

  // Output record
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
    end else if (tro_evict_s3) begin
      tro_out_data[TCP_LSB+:TCP_W]   = tro_slice_s3[TCP_W-1:0];
      tro_out_data[HOLD_LSB+:HOLD_W] = tro_slice_s3[TCP_W+:HOLD_W];
    end
  end

  wire [REC_W-1:0] tro_out_record;

  mw_skid #(
      .WIDTH(REC_W)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (tro_valid_s3),
      .in_ready (tro_out_ready),
      .in_data  ({tro_type_s3, tro_slot_s3, tro_flow_s3, tro_tag_s3, tro_out_data}),
      .out_valid(dn_valid),
      .out_ready(dn_ready),
      .out_data (tro_out_record)
  );

  assign {dn_type, dn_slot, dn_flow, dn_tag, dn_data} = tro_out_record;

endmodule
