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

  localparam integer SLOT_W = $clog2(SLOTS);

  // Slice word: TCP fields as in the context, then the held fields and the
  // owed marks
  localparam integer TCP_LSB = CX_TCP_STATE_LSB;
  localparam integer TCP_W = CX_ANOM_LSB + 1 - CX_TCP_STATE_LSB;
  localparam integer HOLD_LSB = CX_HELD_VALID_LSB;
  localparam integer HOLD_W = CX_HELD_CNT_LSB + CX_HELD_CNT_W - CX_HELD_VALID_LSB;
  localparam integer OWED_LSB = CX_HELD_OWED_LSB;
  localparam integer OWED_W = CX_HELD_OWED_W;
  localparam integer HELD_ALL_W = HOLD_W + OWED_W;
  localparam integer SLICE_W = TCP_W + HELD_ALL_W + EPOCH_W + 1;
  localparam integer SL_STATE = CX_TCP_STATE_LSB - TCP_LSB;
  localparam integer SL_SEQ_VALID = CX_SEQ_VALID_LSB - TCP_LSB;
  localparam integer SL_NEXT = CX_NEXT_SEQ_LSB - TCP_LSB;
  localparam integer SL_BASE = CX_BASE_SEQ_LSB - TCP_LSB;
  localparam integer SL_ANOM = CX_ANOM_LSB - TCP_LSB;
  localparam integer SL_HELD_VALID = TCP_W + CX_HELD_VALID_LSB - HOLD_LSB;
  localparam integer SL_HELD_IDX = TCP_W + CX_HELD_IDX_LSB - HOLD_LSB;
  localparam integer SL_HOLD_TICK = TCP_W + CX_HOLD_TICK_LSB - HOLD_LSB;
  localparam integer SL_HELD_E = TCP_W + CX_HELD_LSB - HOLD_LSB;
  localparam integer SL_HELD_CNT = TCP_W + CX_HELD_CNT_LSB - HOLD_LSB;
  localparam integer SL_OWED = TCP_W + HOLD_W;
  localparam integer SL_EPOCH = TCP_W + HELD_ALL_W;
  localparam integer SL_STALE = SL_EPOCH + EPOCH_W;
  localparam integer HELD_E_W = CX_HELD_ENTRY_W;
  localparam integer HELD_IDX_W = CX_HELD_IDX_W;
  localparam integer HELD_SLOT_W = HELD_IDX_W + 2;
  localparam integer DEFER_ADDR_W = $clog2(DEFER_RECORDS);

  // Hold event bits
  localparam integer HEV_HELD = 0;
  localparam integer HEV_OVERFLOW = 1;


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
  output wire [7:0] hold_evt;

  /* verilator lint_off UNUSEDSIGNAL */
  wire tro_unused = &{1'b0, mem_rdat_tag, mem_b_tag};
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Pipeline: s0 accepts and reads the slot RAM, s1 and s2 forward newer
  // writes, s2 does the sequence arithmetic, s3 decides and writes back.
  // Every stage moves together when the output skid buffer has room.

  reg tro_running;
  wire tro_out_ready;
  wire tro_defer_room;
  wire tro_defer_s3;
  wire tro_hold_wait;
  wire tro_msg_wait;
  wire tro_advance = tro_out_ready && (tro_defer_room || !tro_defer_s3) && !tro_hold_wait &&
      !tro_msg_wait;

  // Input: records from mw_flw, or deferred packets once their drain is done.
  // The source changes only between packets.
  wire tro_q_valid;
  wire [REC_W-1:0] tro_q_record;
  wire tro_release;
  reg tro_up_open;
  reg tro_q_open;
  wire tro_sel_q = tro_q_open || (!tro_up_open && tro_release && tro_q_valid);

  // A FLUSH is followed by an empty cycle, in which it writes its slice (see
  // the slot writes)
  reg tro_flush_gap;
  wire tro_in_valid = (tro_sel_q ? tro_q_valid : up_valid) && !tro_flush_gap;
  wire [REC_TYPE_W-1:0] tro_in_type;
  wire [REC_SLOT_W-1:0] tro_in_slot;
  wire [REC_FLOW_W-1:0] tro_in_flow;
  wire [REC_TAG_W-1:0] tro_in_tag;
  wire [REC_DATA_W-1:0] tro_in_data;

  assign {tro_in_type, tro_in_slot, tro_in_flow, tro_in_tag, tro_in_data} = tro_sel_q ?
      tro_q_record : {up_type, up_slot, up_flow, up_tag, up_data};

  wire tro_up_fire = tro_in_valid && tro_advance;
  wire tro_q_pop = tro_up_fire && tro_sel_q;

  assign up_ready  = tro_advance && !tro_sel_q && !tro_flush_gap;
  assign init_done = tro_running;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tro_up_open <= 1'b0;
      tro_q_open  <= 1'b0;
    end else if (tro_up_fire) begin
      if (tro_sel_q) begin
        tro_q_open <= (tro_in_type == REC_START);
      end else begin
        tro_up_open <= (tro_in_type == REC_START);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tro_flush_gap <= 1'b0;
    end else if (tro_advance) begin
      tro_flush_gap <= tro_up_fire && (tro_in_type == REC_FLUSH);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tro_running <= 1'b0;
    end else begin
      tro_running <= 1'b1;
    end
  end

  // Slot RAM and its write port
  wire tro_up_reads = (tro_in_type == REC_START) || (tro_in_type == REC_EVICT) ||
      (tro_in_type == REC_FLUSH);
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
      .rd_addr(tro_in_slot[SLOT_W-1:0]),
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
  reg tro_fromq_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tro_valid_s1 <= 1'b0;
    end else if (tro_advance) begin
      tro_valid_s1 <= tro_in_valid;
    end
  end

  always @(posedge clk) begin
    if (tro_up_fire) begin
      tro_type_s1  <= tro_in_type;
      tro_slot_s1  <= tro_in_slot;
      tro_flow_s1  <= tro_in_flow;
      tro_tag_s1   <= tro_in_tag;
      tro_data_s1  <= tro_in_data;
      tro_fromq_s1 <= tro_sel_q;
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
  reg tro_fromq_s2;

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
      tro_fromq_s2 <= tro_fromq_s1;
    end
  end

  // The record one ahead may write this slot in this very cycle (see the
  // slot writes below)
  wire [SLICE_W-1:0] tro_slice_s2;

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

  // Segment classes, compared here to shorten stage 3
  wire tro_in_order_s2 = tro_init_s2 || (tro_first_s2 == tro_next_s2);
  wire tro_end_after_s2 = !tro_end_diff_s2[SEQ_W-1] && (tro_end_diff_s2 != {SEQ_W{1'b0}});
  wire tro_window_s2 = (tro_end_diff_s2[SEQ_W-1:16] == {(SEQ_W - 16) {1'b0}});
  wire [LEN_W-1:0] tro_trim_s2 = tro_next_s2[LEN_W-1:0] - tro_first_s2[LEN_W-1:0];

  // Held entries against this segment, registered for the decision
  wire tro_hold_on = (HOLD != 0);
  wire tro_held_valid_s2 = tro_hold_on && tro_slice_s2[SL_HELD_VALID];
  wire [LEN_W-1:0] tro_len14_s2 = tro_data_s2[ST_PAY_LEN_LSB+:LEN_W];
  wire [LEN_W-1:0] tro_new_bytes_s2 = tro_in_order_s2 ? tro_len14_s2 : tro_end_diff_s2[LEN_W-1:0];
  wire [LEN_W-1:0] tro_cap_s2;
  wire tro_cut_s2;
  wire tro_covered_s2;
  wire tro_held_overlap_s2;
  wire tro_reached_s2;
  wire tro_reached_zero_s2;
  wire tro_dup_s2;
  wire tro_pos_found_s2;
  wire [1:0] tro_pos_s2;
  wire [63:0] tro_e_dist_s2;
  wire [15:0] tro_nearest_s2;

  mw_tro_held #(
      .ENTRY_W(HELD_E_W),
      .LEN_W  (LEN_W)
  ) u_held (
      .held_valid  (tro_held_valid_s2),
      .entries     (tro_slice_s2[SL_HELD_E+:4*HELD_E_W]),
      .owed        (tro_held_valid_s2 ? tro_slice_s2[SL_OWED+:OWED_W] : 4'd0),
      .next_seq    (tro_next_s2[15:0]),
      .base_seq    (tro_base_s2[15:0]),
      .new_bytes   (tro_new_bytes_s2),
      .gap         (tro_start_diff_s2[15:0]),
      .len         (tro_len14_s2),
      .window      (tro_window_s2),
      .cap         (tro_cap_s2),
      .cut         (tro_cut_s2),
      .covered     (tro_covered_s2),
      .overlap     (tro_held_overlap_s2),
      .reached     (tro_reached_s2),
      .reached_zero(tro_reached_zero_s2),
      .dup         (tro_dup_s2),
      .pos_found   (tro_pos_found_s2),
      .pos         (tro_pos_s2),
      .distance    (tro_e_dist_s2),
      .nearest     (tro_nearest_s2)
  );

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
  reg [15:0] tro_end_diff_s3;
  reg [SEQ_W-1:0] tro_first_off_s3;
  reg [SEQ_W-1:0] tro_next_off_s3;
  reg [SEQ_W-1:0] tro_new_next_s3;
  reg tro_in_order_s3;
  reg tro_end_after_s3;
  reg tro_window_s3;
  reg [LEN_W-1:0] tro_trim_s3;
  reg tro_fromq_s3;
  reg [LEN_W-1:0] tro_cap;
  reg tro_cut;
  reg tro_covered;
  reg tro_held_overlap;
  reg tro_reached;
  reg tro_reached_zero;
  reg tro_dup;
  reg tro_pos_found;
  reg [1:0] tro_pos;
  reg [63:0] tro_e_dist;
  reg [15:0] tro_nearest;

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
      tro_end_diff_s3 <= tro_end_diff_s2[15:0];
      tro_first_off_s3 <= tro_first_off_s2;
      tro_next_off_s3 <= tro_next_off_s2;
      tro_new_next_s3 <= tro_new_next_s2;
      tro_in_order_s3 <= tro_in_order_s2;
      tro_end_after_s3 <= tro_end_after_s2;
      tro_window_s3 <= tro_window_s2;
      tro_trim_s3 <= tro_trim_s2;
      tro_fromq_s3 <= tro_fromq_s2;
      tro_cap <= tro_cap_s2;
      tro_cut <= tro_cut_s2;
      tro_covered <= tro_covered_s2;
      tro_held_overlap <= tro_held_overlap_s2;
      tro_reached <= tro_reached_s2;
      tro_reached_zero <= tro_reached_zero_s2;
      tro_dup <= tro_dup_s2;
      tro_pos_found <= tro_pos_found_s2;
      tro_pos <= tro_pos_s2;
      tro_e_dist <= tro_e_dist_s2;
      tro_nearest <= tro_nearest_s2;
    end
  end

  wire tro_fire_s3 = tro_valid_s3 && tro_advance;
  wire tro_start_s3 = (tro_type_s3 == REC_START);
  wire tro_end_s3 = (tro_type_s3 == REC_END);
  wire tro_fill_s3 = (tro_type_s3 == REC_FILL);
  wire tro_evict_s3 = (tro_type_s3 == REC_EVICT);
  wire tro_flush_s3 = (tro_type_s3 == REC_FLUSH);
  wire [SLOT_W-1:0] tro_index_s3 = tro_slot_s3[SLOT_W-1:0];

  // Packet fields
  wire [ST_FLW_STAT_W-1:0] tro_flw_stat = tro_data_s3[ST_FLW_STAT_LSB+:ST_FLW_STAT_W];
  wire tro_has_slot = (tro_flw_stat == FLW_HIT) || (tro_flw_stat == FLW_FILLED) ||
      (tro_flw_stat == FLW_NEW);
  wire tro_no_context = (tro_flw_stat == FLW_FULL) || (tro_flw_stat == FLW_DRAM_ERR);
  wire tro_tcp = (tro_data_s3[ST_PROTO_LSB+:8] == PROTO_TCP);
  wire tro_reinj = tro_data_s3[ST_REINJ_LSB];
  wire [LEN_W-1:0] tro_len = tro_data_s3[ST_PAY_LEN_LSB+:LEN_W];
  wire tro_len_big = (tro_data_s3[ST_PAY_LEN_LSB+LEN_W+:PAY_LEN_W-LEN_W] != {(PAY_LEN_W - LEN_W) {1'b0}});
  wire tro_empty = (tro_len == {LEN_W{1'b0}});
  wire [GROUP_W-1:0] tro_group = tro_data_s3[ST_HDR_GROUP_LSB+:GROUP_W];
  wire tro_closed = fail_mode[tro_group];
  wire tro_fin = tro_data_s3[ST_TCP_FLAGS_LSB+FLAG_FIN];
  wire tro_syn = tro_data_s3[ST_TCP_FLAGS_LSB+FLAG_SYN];
  wire tro_rst = tro_data_s3[ST_TCP_FLAGS_LSB+FLAG_RST];

  wire [EPOCH_W-1:0] tro_epoch = tro_data_s3[ST_EPOCH_LSB+:EPOCH_W];

  // Segment classes. The first segment of a flow is in order by definition.
  wire tro_in_order = tro_in_order_s3;
  wire tro_behind = !tro_init_s3 && tro_start_diff_s3[SEQ_W-1];
  wire tro_end_after = tro_end_after_s3;
  wire tro_overlap = tro_behind && tro_end_after;
  wire tro_old = tro_behind && !tro_end_after;
  wire [LEN_W-1:0] tro_trim = tro_trim_s3;

  // Current slice, with the first segment's base
  wire [CX_TCP_STATE_W-1:0] tro_state = tro_slice_s3[SL_STATE+:CX_TCP_STATE_W];
  wire [SEQ_W-1:0] tro_base = tro_init_s3 ? tro_first_s3 : tro_slice_s3[SL_BASE+:SEQ_W];
  wire [SEQ_W-1:0] tro_next = tro_init_s3 ? tro_first_s3 : tro_slice_s3[SL_NEXT+:SEQ_W];
  wire [SEQ_W-1:0] tro_first_off = tro_init_s3 ? {SEQ_W{1'b0}} : tro_first_off_s3;

  // ---------------------------------------------------------------------------
  // Held entries against this segment, compared in stage 2

  wire tro_held_valid = tro_hold_on && tro_slice_s3[SL_HELD_VALID];
  wire [HELD_IDX_W-1:0] tro_held_idx = tro_slice_s3[SL_HELD_IDX+:HELD_IDX_W];
  wire [2:0] tro_held_cnt = tro_slice_s3[SL_HELD_CNT+:3];
  wire [3:0] tro_owed = tro_held_valid ? tro_slice_s3[SL_OWED+:OWED_W] : 4'd0;
  wire tro_any_owed = (tro_owed != 4'd0);

  wire [15:0] tro_gap = tro_start_diff_s3[15:0];
  wire tro_window = tro_window_s3;

  wire tro_alloc_valid;
  wire [HELD_IDX_W-1:0] tro_alloc_index;
  wire tro_alloc_fresh;
  wire tro_move_room;
  wire tro_timeout_frame;
  wire tro_can_hold = tro_hold_on && tro_window && tro_pos_found &&
      (tro_held_valid || tro_alloc_valid) && !tro_timeout_frame;

  // ---------------------------------------------------------------------------
  // Draining slots. An END is matched by its packet's slot.

  reg [SLOT_W-1:0] tro_pend_slot;
  wire [SLOT_W-1:0] tro_dr_key = tro_end_s3 ? tro_pend_slot : tro_index_s3;
  wire [REC_SLOT_W-1:0] tro_q_rec_slot = tro_q_record[REC_W-REC_TYPE_W-1-:REC_SLOT_W];
  wire tro_q_in_flight = (tro_valid_s1 && tro_fromq_s1) || (tro_valid_s2 && tro_fromq_s2) ||
      (tro_valid_s3 && tro_fromq_s3);
  wire tro_draining;
  wire tro_dr_skip;
  wire tro_dr_timeout;
  wire tro_dr_open;
  wire tro_dr_free_found;
  wire [3:0] tro_left_at;
  wire tro_drain_go;
  wire tro_drain_new;
  wire tro_drain_end;

  // A START of a draining slot waits in the deferred queue, and so does a
  // released one whose slot has started another drain meanwhile
  wire tro_defer_start = tro_hold_on && tro_start_s3 && tro_has_slot && tro_draining &&
      !tro_reinj && !tro_fromq_s3;

  // Frames re-injected by a hold timeout take the fail mode, not another hold
  assign tro_timeout_frame = tro_reinj && tro_dr_timeout;
  wire tro_open_frame = tro_reinj && tro_dr_open;

  // ---------------------------------------------------------------------------
  // Decision

  reg [ST_TRO_ACT_W-1:0] tro_act;
  reg [ST_TRO_REASON_W-1:0] tro_reason;
  reg tro_disc;
  reg tro_anom;
  reg [LEN_W-1:0] tro_scan_off;
  reg [LEN_W-1:0] tro_scan_len;
  reg [SEQ_W-1:0] tro_stream_off;
  reg tro_advance_next;
  reg [SEQ_W-1:0] tro_set_next;
  reg tro_commit;
  reg tro_hold;
  reg tro_drain_all;
  reg [16:0] tro_step;
  reg [6:0] tro_events;
  reg [1:0] tro_hold_events;

  always @* begin
    tro_act = TRO_NOSCAN;
    tro_reason = TRO_RSN_NONE;
    tro_disc = 1'b0;
    tro_anom = 1'b0;
    tro_scan_off = {LEN_W{1'b0}};
    tro_scan_len = {LEN_W{1'b0}};
    tro_stream_off = {SEQ_W{1'b0}};
    tro_advance_next = 1'b0;
    tro_set_next = tro_new_next_s3;
    tro_commit = 1'b0;
    tro_hold = 1'b0;
    tro_drain_all = 1'b0;
    tro_step = 17'd0;
    tro_events = 7'd0;
    tro_hold_events = 2'd0;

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
        tro_step = {16'd0, tro_in_order && tro_fin};
      end else if ((tro_in_order || tro_overlap) && tro_covered) begin
        // Every new byte lies in a held entry at next: the held copy wins
        tro_events[EV_RETRANS] = 1'b1;
      end else if (tro_in_order || tro_overlap) begin
        // New bytes up to the first held entry they run into
        tro_act = TRO_SCAN;
        tro_anom = tro_overlap || tro_cut || tro_held_overlap;
        tro_scan_off = tro_in_order ? {LEN_W{1'b0}} : tro_trim;
        tro_scan_len = tro_cap;
        tro_stream_off = tro_in_order ? tro_first_off : tro_next_off_s3;
        tro_advance_next = 1'b1;
        tro_set_next = tro_next + {{(SEQ_W - LEN_W) {1'b0}}, tro_cap} +
            {{(SEQ_W - 1) {1'b0}}, tro_fin && !tro_cut};
        tro_step = {{(17 - LEN_W) {1'b0}}, tro_cap} + {16'd0, tro_fin && !tro_cut};
        // Frames of a fail-open timeout count as gaps, and the first one after
        // the skipped gap carries the discontinuity
        tro_disc = tro_reinj && tro_dr_skip;
        tro_events[EV_INORDER] = tro_in_order && !tro_open_frame;
        tro_events[EV_ANOMALY] = tro_overlap && !tro_open_frame;
        tro_events[EV_OOO] = tro_open_frame;
        tro_events[EV_FAIL_OPEN] = tro_open_frame;
      end else if (tro_old) begin
        tro_events[EV_RETRANS] = 1'b1;
      end else if (tro_dup) begin
        // Bytes already held: the held copy wins
        tro_events[EV_RETRANS] = 1'b1;
      end else if (tro_can_hold) begin
        tro_act = TRO_HOLD;
        tro_hold = 1'b1;
        tro_events[EV_OOO] = 1'b1;
        tro_hold_events[HEV_HELD] = 1'b1;
      end else if (tro_closed) begin
        // Gap, fail closed: dropped and no state change
        tro_act = TRO_DROP;
        tro_reason = TRO_RSN_OOO;
        tro_commit = 1'b0;
        tro_events[EV_OOO] = 1'b1;
        tro_events[EV_FAIL_CLOSED] = 1'b1;
        tro_hold_events[HEV_OVERFLOW] = tro_hold_on && !tro_timeout_frame;
      end else begin
        // Gap, fail open: skip to the segment and release what is held
        tro_act = TRO_SCAN;
        tro_disc = 1'b1;
        tro_scan_len = tro_len;
        tro_stream_off = tro_first_off;
        tro_advance_next = 1'b1;
        tro_drain_all = tro_held_valid;
        tro_step = tro_window ? {1'b0, tro_end_diff_s3} + {16'd0, tro_fin} : 17'h10000;
        tro_events[EV_OOO] = 1'b1;
        tro_events[EV_FAIL_OPEN] = 1'b1;
        tro_hold_events[HEV_OVERFLOW] = tro_hold_on && !tro_timeout_frame;
      end
    end
  end

  // The epoch change is decided here, in decision order, because deferred
  // packets pass mw_flw's lookup ahead of re-injected frames decided before them.
  // mw_ver keeps the saved chains at a packet that carries none, so a flagged
  // packet without chains leaves the stale mark, and the next carrying packet
  // is flagged too.
  wire tro_carry = (tro_act == TRO_SCAN) && tro_has_slot && tro_tcp &&
      (tro_scan_len != {LEN_W{1'b0}});
  wire tro_new_flow = tro_data_s3[ST_NEWFLOW_LSB];
  wire tro_epoch_chg = tro_has_slot && !tro_new_flow &&
      ((tro_slice_s3[SL_EPOCH+:EPOCH_W] != tro_epoch) || (tro_slice_s3[SL_STALE] && tro_carry));
  wire tro_stale = !tro_new_flow && !tro_carry && (tro_slice_s3[SL_STALE] || tro_epoch_chg);

  // A drain is wanted when next reaches a held entry, or while one is owed.
  // When only owed entries are due, the others stay held under the same index.
  wire tro_drain_reached = (tro_act == TRO_SCAN) ? tro_reached : tro_reached_zero;
  wire tro_want_drain = tro_held_valid && tro_commit &&
      (tro_drain_all || tro_any_owed || tro_drain_reached);
  wire tro_owed_only = !tro_drain_all && !tro_drain_reached;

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

  // New slice, held entries kept; a hold adds its entry
  wire [15:0] tro_hold_off = tro_first_off_s3[15:0];
  reg [SLICE_W-1:0] tro_new_slice;

  always @* begin
    tro_new_slice = tro_slice_s3;
    tro_new_slice[SL_STATE+:CX_TCP_STATE_W] = tro_new_state;
    tro_new_slice[SL_SEQ_VALID] = 1'b1;
    tro_new_slice[SL_BASE+:SEQ_W] = tro_base;
    tro_new_slice[SL_NEXT+:SEQ_W] = tro_advance_next ? tro_set_next : tro_next;
    tro_new_slice[SL_ANOM] = tro_slice_s3[SL_ANOM] || tro_anom;
    if (tro_hold) begin
      tro_new_slice[SL_HELD_VALID] = 1'b1;
      tro_new_slice[SL_HELD_CNT+:3] = tro_held_cnt + 3'd1;
      tro_new_slice[SL_HELD_E+HELD_E_W*tro_pos+:HELD_E_W] = {tro_len, tro_hold_off};
      if (!tro_held_valid) begin
        tro_new_slice[SL_HELD_IDX+:HELD_IDX_W] = tro_alloc_index;
        tro_new_slice[SL_HOLD_TICK+:16] = tick;
        tro_new_slice[SL_HELD_CNT+:3] = 3'd1;
        tro_new_slice[SL_OWED+:OWED_W] = 4'd0;
      end
    end
  end

  // Every packet with a slot records its epoch at its good END, and only a
  // committing TCP segment changes the rest
  reg [SLICE_W-1:0] tro_kept_slice;

  always @* begin
    tro_kept_slice = tro_commit ? tro_new_slice : tro_slice_s3;
    tro_kept_slice[SL_EPOCH+:EPOCH_W] = tro_epoch;
    tro_kept_slice[SL_STALE] = tro_stale;
  end

  // Distance of every entry after this packet, for the drain order
  reg [15:0] tro_new_dist[0:3];

  always @* begin : tro_dist
    integer i;
    for (i = 0; i < 4; i = i + 1) begin
      tro_new_dist[i] = tro_e_dist[16*i+:16];
    end
    if (tro_hold) begin
      tro_new_dist[tro_pos] = tro_gap;
    end
  end

  // Held fields for an END whose drain cannot start. Entries that next has
  // passed wholly are marked owed, because their 16-bit offsets would soon
  // read as lying ahead of next. An entry that next now lies inside is cut
  // down to its bytes beyond next, so it keeps them from later copies.
  reg [HELD_ALL_W-1:0] tro_owe_held;

  always @* begin : tro_owe
    integer i;
    reg [LEN_W-1:0] e_len;
    reg [15:0] e_skip;
    reg passed;
    reg straddles;
    tro_owe_held = tro_kept_slice[TCP_W+:HELD_ALL_W];
    for (i = 0; i < 4; i = i + 1) begin
      e_len = tro_kept_slice[SL_HELD_E+HELD_E_W*i+16+:LEN_W];
      e_skip = tro_step[15:0] - tro_new_dist[i];
      passed = tro_hold_on && tro_kept_slice[SL_HELD_VALID] && (e_len != {LEN_W{1'b0}}) &&
          ({1'b0, tro_new_dist[i]} < tro_step);
      straddles = passed && !tro_kept_slice[SL_OWED+i] &&
          ({2'b0, tro_new_dist[i]} + {4'd0, e_len} > {1'b0, tro_step});
      if (straddles) begin
        tro_owe_held[SL_HELD_E-TCP_W+HELD_E_W*i+:16] =
            tro_kept_slice[SL_HELD_E+HELD_E_W*i+:16] + e_skip;
        tro_owe_held[SL_HELD_E-TCP_W+HELD_E_W*i+16+:LEN_W] = e_len - e_skip[LEN_W-1:0];
      end else if (passed) begin
        tro_owe_held[SL_OWED-TCP_W+i] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pending change of the packet in flight, applied at its END

  reg tro_pend_valid;
  reg [REC_FLOW_W-1:0] tro_pend_flow;
  reg [GROUP_W-1:0] tro_pend_group;
  reg [SLICE_W-1:0] tro_pend_slice;
  reg [HELD_ALL_W-1:0] tro_pend_owe;
  reg [6:0] tro_pend_events;
  reg [1:0] tro_pend_hold_events;
  reg tro_pend_hold;
  reg tro_pend_alloc;
  reg tro_pend_fresh;
  reg [1:0] tro_pend_pos;
  reg tro_pend_drain;
  reg tro_pend_owed_only;
  reg tro_pend_reinj;
  reg tro_pend_defer;
  reg tro_pend_pass;
  reg [15:0] tro_pend_dist[0:3];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tro_pend_valid <= 1'b0;
      tro_pend_slot <= {SLOT_W{1'b0}};
      tro_pend_events <= 7'd0;
      tro_pend_hold_events <= 2'd0;
      tro_pend_hold <= 1'b0;
      tro_pend_alloc <= 1'b0;
      tro_pend_fresh <= 1'b0;
      tro_pend_pos <= 2'd0;
      tro_pend_drain <= 1'b0;
      tro_pend_owed_only <= 1'b0;
      tro_pend_reinj <= 1'b0;
      tro_pend_defer <= 1'b0;
      tro_pend_pass <= 1'b0;
    end else if (tro_fire_s3 && tro_start_s3) begin
      tro_pend_valid <= tro_has_slot && !tro_defer_start;
      tro_pend_slot <= tro_index_s3;
      tro_pend_events <= tro_defer_start ? 7'd0 : tro_events;
      tro_pend_hold_events <= tro_defer_start ? 2'd0 : tro_hold_events;
      tro_pend_hold <= tro_hold && !tro_defer_start;
      tro_pend_alloc <= tro_hold && !tro_held_valid;
      tro_pend_fresh <= tro_alloc_fresh;
      tro_pend_pos <= tro_pos;
      tro_pend_drain <= tro_want_drain && !tro_defer_start;
      tro_pend_owed_only <= tro_owed_only;
      tro_pend_reinj <= tro_reinj && tro_has_slot && tro_hold_on;
      tro_pend_defer <= tro_defer_start;
      tro_pend_pass <= tro_hold_on && tro_has_slot && !tro_fromq_s3;
    end
  end

  always @(posedge clk) begin : tro_pend_store
    integer i;
    if (tro_fire_s3 && tro_start_s3) begin
      tro_pend_slice <= tro_kept_slice;
      tro_pend_owe   <= tro_owe_held;
      tro_pend_flow  <= tro_flow_s3;
      tro_pend_group <= tro_group;
      for (i = 0; i < 4; i = i + 1) begin
        tro_pend_dist[i] <= tro_new_dist[i];
      end
    end
  end

  wire tro_end_fire = tro_fire_s3 && tro_end_s3 && !tro_pend_defer;
  wire tro_good_end = tro_end_fire && (tro_data_s3[EN_STATUS_LSB+:EN_STATUS_W] == FSTAT_GOOD);

  // A good END that writes, without the stall, for the write data and the forward
  wire tro_end_writes = tro_valid_s3 && tro_end_s3 && !tro_pend_defer && tro_pend_valid &&
      (tro_data_s3[EN_STATUS_LSB+:EN_STATUS_W] == FSTAT_GOOD);

  // ---------------------------------------------------------------------------
  // Hold timeout: a FLUSH record answering the outstanding flush request. Fail
  // open skips next to the nearest held entry and drains. Fail closed leaves
  // next and drains too. The frames are never held again as they come back, so
  // under fail closed each is dropped and gets its verdict in mw_vdt. Both free
  // the held-flow index.

  wire tro_scan_pend_valid;
  wire [REC_FLOW_W-1:0] tro_scan_pend_flow;
  wire [GROUP_W-1:0] tro_scan_pend_group;
  wire tro_flush_hit = tro_hold_on && tro_flush_s3 && tro_scan_pend_valid &&
      (tro_data_s3[FL_KIND_LSB+:FL_KIND_W] == FLUSH_HOLD_TIMEOUT) &&
      (tro_flow_s3 == tro_scan_pend_flow);
  wire tro_flush_fire = tro_fire_s3 && tro_flush_hit;
  wire tro_rij_room;

  // The fail mode needs a drain entry. Without one the FLUSH changes nothing,
  // and the scan asks again on its next pass. A flow whose held entries are
  // all owed has nothing waiting beyond next, so its FLUSH only starts the
  // owed drain.
  wire tro_flush_room = tro_rij_room && (tro_draining || tro_dr_free_found);
  wire tro_flush_held = tro_flush_fire && tro_held_valid && tro_flush_room;
  wire tro_flush_closed = fail_mode[tro_scan_pend_group];
  wire [2:0] tro_live_cnt;
  wire tro_flush_timeout = tro_flush_held && (tro_live_cnt != 3'd0);
  wire tro_flush_drain = tro_flush_timeout && !tro_flush_closed;
  wire tro_flush_drop = tro_flush_timeout && tro_flush_closed;
  reg [SLICE_W-1:0] tro_flush_slice;

  always @* begin
    tro_flush_slice = tro_slice_s3;
    tro_flush_slice[TCP_W+:HELD_ALL_W] = {HELD_ALL_W{1'b0}};
    if (!tro_flush_closed && (tro_live_cnt != 3'd0)) begin
      tro_flush_slice[SL_NEXT+:SEQ_W] = tro_slice_s3[SL_NEXT+:SEQ_W] +
          {{(SEQ_W - 16) {1'b0}}, tro_nearest};
    end
  end

  // Drain order: held entries ranked by distance from next, of the pending
  // slice at an END or of the slot's own slice at a FLUSH. Owed entries lie
  // behind next and go first. A partial drain at an END takes the owed
  // entries alone and keeps the index for the others.
  wire [SLICE_W-1:0] tro_rank_slice = tro_flush_s3 ? tro_slice_s3 : tro_pend_slice;
  wire tro_partial;
  reg [3:0] tro_rank_used;
  reg [3:0] tro_rank_valid;
  reg [16:0] tro_rank_dist[0:3];
  reg [2:0] tro_rank[0:3];
  reg [7:0] tro_order;
  reg [2:0] tro_order_cnt;
  reg [2:0] tro_rank_live;

  always @* begin : tro_ranking
    integer i;
    integer j;
    tro_order = 8'd0;
    tro_order_cnt = 3'd0;
    tro_rank_live = 3'd0;
    for (i = 0; i < 4; i = i + 1) begin
      tro_rank_used[i] = tro_rank_slice[SL_HELD_VALID] &&
          (tro_rank_slice[SL_HELD_E+HELD_E_W*i+16+:LEN_W] != {LEN_W{1'b0}});
      tro_rank_valid[i] = tro_rank_used[i] && (!tro_partial || tro_rank_slice[SL_OWED+i]);
      tro_rank_dist[i] = {
        !tro_rank_slice[SL_OWED+i], tro_flush_s3 ? tro_e_dist[16*i+:16] : tro_pend_dist[i]
      };
      if (tro_rank_used[i] && !tro_rank_slice[SL_OWED+i]) begin
        tro_rank_live = tro_rank_live + 3'd1;
      end
    end
    for (i = 0; i < 4; i = i + 1) begin
      tro_rank[i] = 3'd0;
      for (j = 0; j < 4; j = j + 1) begin
        if (tro_rank_valid[j] && ((tro_rank_dist[j] < tro_rank_dist[i]) ||
                                  ((tro_rank_dist[j] == tro_rank_dist[i]) && (j < i)))) begin
          tro_rank[i] = tro_rank[i] + 3'd1;
        end
      end
      if (tro_rank_valid[i]) begin
        tro_order[2*tro_rank[i][1:0]+:2] = i[1:0];
        tro_order_cnt = tro_order_cnt + 3'd1;
      end
    end
  end

  assign tro_live_cnt = tro_rank_live;

  // Partial at an END whose drain is due to owed entries alone while others are held
  wire [3:0] tro_pend_used_live = {
    tro_pend_slice[SL_HELD_E+HELD_E_W*3+16+:LEN_W] != {LEN_W{1'b0}},
    tro_pend_slice[SL_HELD_E+HELD_E_W*2+16+:LEN_W] != {LEN_W{1'b0}},
    tro_pend_slice[SL_HELD_E+HELD_E_W*1+16+:LEN_W] != {LEN_W{1'b0}},
    tro_pend_slice[SL_HELD_E+16+:LEN_W] != {LEN_W{1'b0}}
  } & ~tro_pend_slice[SL_OWED+:OWED_W];
  assign tro_partial = !tro_flush_s3 && tro_pend_owed_only && (tro_pend_used_live != 4'd0);

  wire tro_end_dr_hit = tro_draining;

  // Slice written at a good END: with the held entries cleared if they drain,
  // and with the owed marks and cuts if they do not. The clear is the drain
  // start without the stall, which is part of the write enable, to keep the
  // decision off the RAM write data.
  wire tro_commit_drain = tro_end_writes && tro_pend_drain && tro_rij_room &&
      (tro_draining || tro_dr_free_found);
  reg [SLICE_W-1:0] tro_commit_slice;

  always @* begin : tro_commit_write
    integer i;
    tro_commit_slice = tro_pend_slice;
    if (!tro_commit_drain) begin
      tro_commit_slice[TCP_W+:HELD_ALL_W] = tro_pend_owe;
    end else if (tro_partial) begin
      for (i = 0; i < 4; i = i + 1) begin
        if (tro_pend_slice[SL_OWED+i]) begin
          tro_commit_slice[SL_HELD_E+HELD_E_W*i+:HELD_E_W] = {HELD_E_W{1'b0}};
        end
      end
      tro_commit_slice[SL_OWED+:OWED_W] = 4'd0;
      tro_commit_slice[SL_HELD_CNT+:3]  = tro_rank_live;
    end else begin
      tro_commit_slice[TCP_W+:HELD_ALL_W] = {HELD_ALL_W{1'b0}};
    end
  end

  // Moves, allocation and drain jobs at a good END
  wire [HELD_IDX_W-1:0] tro_pend_idx = tro_pend_slice[SL_HELD_IDX+:HELD_IDX_W];
  wire tro_move_push = tro_good_end && tro_pend_hold;

  // A hold waits at its START while the move queue is full. Moves need only
  // mw_pbf and mw_mem, so the wait always ends.
  assign tro_hold_wait = tro_valid_s3 && tro_start_s3 && tro_hold && !tro_move_room;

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
      .defer_up   (tro_defer_count && !tro_fromq_s3),
      .defer_done (tro_defer_count && tro_fromq_s3),
      .step       (tro_end_fire || tro_flush_fire),
      .end_reinj  (tro_end_fire && tro_pend_reinj),
      .want       ((tro_good_end && tro_pend_drain) || tro_flush_held),
      .skip_set   (tro_flush_drain),
      .skip_clear (tro_fire_s3 && tro_start_s3 && tro_reinj && (tro_act == TRO_SCAN)),
      .timeout_set(tro_flush_timeout),
      .start_slot (tro_flush_s3 ? tro_index_s3 : tro_pend_slot),
      .start_flow (tro_flush_s3 ? tro_flow_s3 : tro_pend_flow),
      .order_cnt  (tro_order_cnt),
      .rij_room   (tro_rij_room),
      .pass       ((tro_fire_s3 && tro_end_s3 && tro_pend_pass) || tro_flush_pass),
      .pass_slot  ({{(REC_SLOT_W - SLOT_W) {1'b0}}, tro_flush_s3 ? tro_index_s3 : tro_pend_slot}),
      .pass_flow  (tro_flush_s3 ? tro_flow_s3 : tro_pend_flow),
      .draining   (tro_draining),
      .free_found (tro_dr_free_found),
      .left_at    (tro_left_at),
      .skip       (tro_dr_skip),
      .timeout    (tro_dr_timeout),
      .fail_open  (tro_dr_open),
      .queue_go   (tro_release),
      .drain_go   (tro_drain_go),
      .drain_new  (tro_drain_new),
      .drain_end  (tro_drain_end),
      .msg_busy   (tro_msg_busy),
      .drain_valid(drain_valid),
      .drain_kind (drain_kind),
      .drain_slot (drain_slot),
      .drain_flow (drain_flow)
  );

  // ---------------------------------------------------------------------------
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
  // stage 3, because the nearest held entry is too slow for the RAM's write
  // data. The record then in stage 2 takes it through the forward.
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
  wire tro_fwd_s2 = (tro_end_writes && (tro_pend_slot == tro_slot_s2[SLOT_W-1:0])) ||
      (tro_load_writes && (tro_index_s3 == tro_slot_s2[SLOT_W-1:0])) ||
      (tro_flush_wr && (tro_flush_wr_slot == tro_slot_s2[SLOT_W-1:0]));

  assign tro_slice_s2 = tro_fwd_s2 ? tro_wr_data : tro_slice_reg_s2;

  // ---------------------------------------------------------------------------
  // Deferred queue: whole records, START and END together

  reg tro_defer_end;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tro_defer_end <= 1'b0;
    end else if (tro_fire_s3 && tro_start_s3) begin
      tro_defer_end <= tro_defer_start;
    end
  end

  assign tro_defer_s3 = tro_valid_s3 && ((tro_start_s3 && tro_defer_start) ||
                                         (tro_end_s3 && tro_defer_end));
  wire [DEFER_ADDR_W:0] tro_q_count;

  mw_fifo_ram #(
      .WIDTH (REC_W),
      .DEPTH (DEFER_RECORDS),
      .ADDR_W(DEFER_ADDR_W),
      .CNT_W (DEFER_ADDR_W + 1)
  ) u_defer (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(tro_fire_s3 && tro_defer_s3),
      .wr_ready(tro_defer_room),
      .wr_data ({tro_type_s3, tro_slot_s3, tro_flow_s3, tro_tag_s3, tro_data_s3}),
      .rd_valid(tro_q_valid),
      .rd_ready(tro_q_pop),
      .rd_data (tro_q_record),
      .count   (tro_q_count)
  );

  // ---------------------------------------------------------------------------
  // Held-flow indices, hold moves and re-injection

  wire tro_give_valid;
  wire [HELD_IDX_W-1:0] tro_give_index;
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
      .give_valid (tro_give_valid),
      .give_index (tro_give_index)
  );

  wire [HELD_SLOT_W-1:0] tro_move_slot = {tro_pend_idx, tro_pend_pos};
  wire tro_move_b_err;

  mw_tro_move u_move (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_valid     (tro_move_push),
      .job_ready     (tro_move_room),
      .job_slot      (tro_move_slot),
      .job_handle    (tro_data_s3[EN_HANDLE_LSB+:HANDLE_W]),
      .job_cells     (tro_data_s3[EN_CELLS_LSB+:CELLS_W]),
      .job_len       (tro_data_s3[EN_FRAME_LEN_LSB+:LEN_W]),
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
      .b_err         (tro_move_b_err)
  );

  wire tro_frame_sent;
  wire tro_rd_err;

  mw_tro_rij u_rij (
      .clk           (clk),
      .rst_n         (rst_n),
      .len_wr_en     (tro_move_push),
      .len_wr_slot   (tro_move_slot),
      .len_wr_len    (tro_data_s3[EN_FRAME_LEN_LSB+:LEN_W]),
      .job_valid     (tro_drain_go),
      .job_ready     (tro_rij_room),
      .job_index     (tro_flush_s3 ? tro_held_idx : tro_pend_idx),
      .job_count     (tro_order_cnt),
      .job_order     (tro_order),
      .job_release   (!tro_partial),
      .job_stamp     (tro_moves_pushed + {15'd0, tro_move_push}),
      .moved         (tro_moved),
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
      .release_valid (tro_give_valid),
      .release_index (tro_give_index),
      .frame_sent    (tro_frame_sent),
      .rd_err        (tro_rd_err)
  );

  // Held-flow table: an entry is written at a first hold and cleared when the
  // flow's held frames drain or are dropped
  wire tro_table_clear = (tro_good_end && tro_drain_go && !tro_partial) || tro_flush_held;

  mw_tro_scan #(
      .FLOWS  (HELD_FLOWS),
      .INDEX_W(HELD_IDX_W)
  ) u_scan (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_en       (tro_table_clear || (tro_good_end && tro_pend_hold && tro_pend_alloc)),
      .wr_index    (tro_flush_s3 ? tro_held_idx : tro_pend_idx),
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
      .pend_done   (tro_fire_s3 && tro_flush_hit)
  );

  // Frames dropped by a fail-closed timeout, counted one a cycle
  reg [2:0] tro_drop_left;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tro_drop_left <= 3'd0;
    end else if (tro_flush_drop) begin
      tro_drop_left <= tro_live_cnt;
    end else if (tro_drop_left != 3'd0) begin
      tro_drop_left <= tro_drop_left - 3'd1;
    end
  end

  // ---------------------------------------------------------------------------
  // Events: a packet's at its good END, the rest as they happen

  reg [7:0] tro_evt;
  reg [7:0] tro_hold_evt;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tro_evt <= 8'd0;
      tro_hold_evt <= 8'd0;
    end else begin
      tro_evt <= {1'b0, tro_good_end ? tro_pend_events : 7'd0};
      tro_hold_evt <= {
        tro_drop_left != 3'd0,
        tro_flush_timeout,
        tro_move_b_err || tro_rd_err,
        tro_drain_new,
        tro_fire_s3 && tro_start_s3 && tro_defer_start && !tro_fromq_s3,
        tro_frame_sent,
        tro_good_end ? tro_pend_hold_events : 2'd0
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
    tro_held_cnt,
    tro_q_rec_slot,
    tro_drain_end,
    tro_dr_free_found,
    tro_left_at,
    tro_end_dr_hit
  };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
