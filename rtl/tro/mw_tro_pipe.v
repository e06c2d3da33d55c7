// Stages 0 to 3 of mw_tro: input select, slot RAM, sequence arithmetic and the held-entry compares
//
// Stage 0 takes a record from mw_flw or from the deferred queue and reads the
// slot RAM, stage 1 takes the read data, stage 2 compares the segment with
// next and with the held entries, and stage 3 holds the registered result for
// the decision. Every stage moves together on tro_advance.
module mw_tro_pipe (
    clk,
    rst_n,
    up_valid,
    up_ready,
    up_type,
    up_slot,
    up_flow,
    up_tag,
    up_data,
    tro_q_valid,
    tro_q_record,
    tro_q_pop,
    tro_release,
    tro_advance,
    tro_wr_en,
    tro_wr_slot,
    tro_wr_data,
    tro_fwd_s2,
    tro_fwd_slices,
    tro_fwd_pick,
    tro_index_s2,
    tro_running,
    tro_q_in_flight,
    tro_valid_s3,
    tro_type_s3,
    tro_slot_s3,
    tro_flow_s3,
    tro_tag_s3,
    tro_data_s3,
    tro_slice_s3,
    tro_init_s3,
    tro_first_s3,
    tro_start_diff_s3,
    tro_end_diff_s3,
    tro_first_off_s3,
    tro_next_off_s3,
    tro_new_next_s3,
    tro_new_bytes_s3,
    tro_in_order_s3,
    tro_end_after_s3,
    tro_window_s3,
    tro_trim_s3,
    tro_fromq_s3,
    tro_cap,
    tro_lead,
    tro_cut,
    tro_covered,
    tro_held_overlap,
    tro_reached,
    tro_reached_zero,
    tro_dup,
    tro_skip,
    tro_hold_block,
    tro_pos_found,
    tro_pos,
    tro_e_dist,
    tro_nearest
);
  parameter integer SLOTS = 8192;
  parameter integer HOLD = 1;

  `include "mw_stream.vh"
  `include "mw_ctx.vh"
  `include "mw_tro_defs.vh"

  localparam integer SLOT_W = $clog2(SLOTS);
  localparam integer FWD_SLICES = 5;

  input wire clk;
  input wire rst_n;

  input wire up_valid;
  output wire up_ready;
  input wire [REC_TYPE_W-1:0] up_type;
  input wire [REC_SLOT_W-1:0] up_slot;
  input wire [REC_FLOW_W-1:0] up_flow;
  input wire [REC_TAG_W-1:0] up_tag;
  input wire [REC_DATA_W-1:0] up_data;

  input wire tro_q_valid;
  input wire [REC_W-1:0] tro_q_record;
  output wire tro_q_pop;
  input wire tro_release;
  input wire tro_advance;

  input wire tro_wr_en;
  input wire [SLOT_W-1:0] tro_wr_slot;
  input wire [SLICE_W-1:0] tro_wr_data;
  input wire tro_fwd_s2;
  input wire [FWD_SLICES*SLICE_W-1:0] tro_fwd_slices;
  input wire [FWD_SLICES:0] tro_fwd_pick;
  output wire [SLOT_W-1:0] tro_index_s2;

  output reg tro_running;
  output wire tro_q_in_flight;

  // Stage 3, registered for the decision
  output reg tro_valid_s3;
  output reg [REC_TYPE_W-1:0] tro_type_s3;
  output reg [REC_SLOT_W-1:0] tro_slot_s3;
  output reg [REC_FLOW_W-1:0] tro_flow_s3;
  output reg [REC_TAG_W-1:0] tro_tag_s3;
  output reg [REC_DATA_W-1:0] tro_data_s3;
  output reg [SLICE_W-1:0] tro_slice_s3;
  output reg tro_init_s3;
  output reg [SEQ_W-1:0] tro_first_s3;
  output reg [SEQ_W-1:0] tro_start_diff_s3;
  output reg [15:0] tro_end_diff_s3;
  output reg [SEQ_W-1:0] tro_first_off_s3;
  output reg [SEQ_W-1:0] tro_next_off_s3;
  output reg [SEQ_W-1:0] tro_new_next_s3;
  output reg [LEN_W-1:0] tro_new_bytes_s3;
  output reg tro_in_order_s3;
  output reg tro_end_after_s3;
  output reg tro_window_s3;
  output reg [LEN_W-1:0] tro_trim_s3;
  output reg tro_fromq_s3;
  output reg [LEN_W-1:0] tro_cap;
  output reg [LEN_W-1:0] tro_lead;
  output reg tro_cut;
  output reg tro_covered;
  output reg tro_held_overlap;
  output reg tro_reached;
  output reg tro_reached_zero;
  output reg tro_dup;
  output reg [LEN_W-1:0] tro_skip;
  output reg tro_hold_block;
  output reg tro_pos_found;
  output reg [1:0] tro_pos;
  output reg [63:0] tro_e_dist;
  output reg [15:0] tro_nearest;

  // Input: records from mw_flw, or deferred packets once their drain is done.
  // The source changes only between packets.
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
  assign tro_q_pop = tro_up_fire && tro_sel_q;

  assign up_ready  = tro_advance && !tro_sel_q && !tro_flush_gap;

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

  // Slice compares a stage early. The RAM forwards every write up to the one
  // in this cycle, and stage 2 picks the result of a write that lands while
  // the record is there.
  wire [SEQ_W-1:0] tro_seq_s1 = tro_data_s1[ST_TCP_SEQ_LSB+:SEQ_W];
  wire [SEQ_W-1:0] tro_first_s1 = tro_seq_s1 +
      {{(SEQ_W - 1) {1'b0}}, tro_data_s1[ST_TCP_FLAGS_LSB+FLAG_SYN]};
  wire [LEN_W-1:0] tro_len_s1 = tro_data_s1[ST_PAY_LEN_LSB+:LEN_W];
  wire [SEQ_W-1:0] tro_seg_end_s1 = tro_first_s1 + {{(SEQ_W - LEN_W) {1'b0}}, tro_len_s1};
  wire [AHEAD_W-1:0] tro_ahead_s1;

  mw_tro_order #(
      .HOLD(HOLD)
  ) u_order_s1 (
      .slice  (tro_slice_s1),
      .first  (tro_first_s1),
      .seg_end(tro_seg_end_s1),
      .len    (tro_len_s1),
      .newflow(tro_data_s1[ST_NEWFLOW_LSB]),
      .ahead  (tro_ahead_s1)
  );

  // Stage 2: sequence arithmetic

  reg tro_valid_s2;
  reg [REC_TYPE_W-1:0] tro_type_s2;
  reg [REC_SLOT_W-1:0] tro_slot_s2;
  reg [REC_FLOW_W-1:0] tro_flow_s2;
  reg [REC_TAG_W-1:0] tro_tag_s2;
  reg [REC_DATA_W-1:0] tro_data_s2;
  reg [SLICE_W-1:0] tro_slice_reg_s2;
  reg [AHEAD_W-1:0] tro_ahead_reg_s2;
  reg [SEQ_W-1:0] tro_first_s2;
  reg [SEQ_W-1:0] tro_seg_end_s2;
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
      tro_ahead_reg_s2 <= tro_ahead_s1;
      tro_first_s2 <= tro_first_s1;
      tro_seg_end_s2 <= tro_seg_end_s1;
      tro_fromq_s2 <= tro_fromq_s1;
    end
  end

  // The record one ahead may write this slot in this very cycle
  assign tro_index_s2 = tro_slot_s2[SLOT_W-1:0];
  wire [SLICE_W-1:0] tro_slice_s2 = tro_fwd_s2 ? tro_wr_data : tro_slice_reg_s2;

  wire [SEQ_W-1:0] tro_fin_s2 = {{(SEQ_W - 1) {1'b0}}, tro_data_s2[ST_TCP_FLAGS_LSB+FLAG_FIN]};
  wire [LEN_W-1:0] tro_len14_s2 = tro_data_s2[ST_PAY_LEN_LSB+:LEN_W];
  wire [SEQ_W-1:0] tro_new_next_s2 = tro_seg_end_s2 + tro_fin_s2;

  // Compares against each slice that stage 3 may write in this cycle. The
  // pick comes late, from the write enable and the drain start, so it only
  // selects between finished results.
  wire [AHEAD_W*(FWD_SLICES+2)-1:0] tro_aheads;
  // The used and owed bits of the read slice are taken again from the
  // registered slice, because the RAM read leaves no time for them in stage 1
  reg [AHEAD_W-1:0] tro_ahead_ram_s2;

  always @* begin : tro_ahead_ram
    integer i;
    reg used;
    tro_ahead_ram_s2 = tro_ahead_reg_s2;
    for (i = 0; i < 4; i = i + 1) begin
      used = (HOLD != 0) && tro_slice_reg_s2[SL_HELD_VALID] &&
          (tro_slice_reg_s2[SL_HELD_E+HELD_E_W*i+16+:LEN_W] != {LEN_W{1'b0}});
      tro_ahead_ram_s2[AH_USED+i] = used;
      tro_ahead_ram_s2[AH_VALID+i] = used && !tro_slice_reg_s2[SL_OWED+i];
    end
  end

  assign tro_aheads[0+:AHEAD_W] = tro_ahead_ram_s2;

  genvar cand;
  generate
    for (cand = 0; cand <= FWD_SLICES; cand = cand + 1) begin : g_fwd
      wire [SLICE_W-1:0] fwd_slice;
      if (cand < FWD_SLICES) begin : g_write
        assign fwd_slice = tro_fwd_slices[SLICE_W*cand+:SLICE_W];
      end else begin : g_clear
        assign fwd_slice = {SLICE_W{1'b0}};
      end

      mw_tro_order #(
          .HOLD(HOLD)
      ) u_order (
          .slice  (fwd_slice),
          .first  (tro_first_s2),
          .seg_end(tro_seg_end_s2),
          .len    (tro_len14_s2),
          .newflow(tro_data_s2[ST_NEWFLOW_LSB]),
          .ahead  (tro_aheads[AHEAD_W*(cand+1)+:AHEAD_W])
      );
    end
  endgenerate

  reg [AHEAD_W-1:0] tro_ahead_s2;

  always @* begin : tro_ahead_pick
    integer k;
    tro_ahead_s2 = tro_fwd_s2 ? {AHEAD_W{1'b0}} : tro_ahead_ram_s2;
    for (k = 0; k <= FWD_SLICES; k = k + 1) begin
      if (tro_fwd_pick[k]) begin
        tro_ahead_s2 = tro_ahead_s2 | tro_aheads[AHEAD_W*(k+1)+:AHEAD_W];
      end
    end
  end

  wire tro_init_s2 = tro_ahead_s2[AH_INIT];
  wire [SEQ_W-1:0] tro_start_diff_s2 = tro_ahead_s2[AH_START_DIFF+:SEQ_W];
  wire [15:0] tro_end_diff_s2 = tro_ahead_s2[AH_END_DIFF+:16];
  wire [SEQ_W-1:0] tro_first_off_s2 = tro_ahead_s2[AH_FIRST_OFF+:SEQ_W];
  wire [SEQ_W-1:0] tro_next_off_s2 = tro_ahead_s2[AH_NEXT_OFF+:SEQ_W];
  wire tro_in_order_s2 = tro_ahead_s2[AH_IN_ORDER];
  wire tro_end_after_s2 = tro_ahead_s2[AH_END_AFTER];
  wire tro_window_s2 = tro_ahead_s2[AH_WINDOW];
  wire [LEN_W-1:0] tro_trim_s2 = tro_ahead_s2[AH_TRIM+:LEN_W];

  // Held entries against this segment, registered for the decision
  wire [LEN_W-1:0] tro_cap_s2;
  wire [LEN_W-1:0] tro_lead_s2;
  wire tro_cut_s2;
  wire tro_covered_s2;
  wire tro_held_overlap_s2;
  wire tro_reached_s2;
  wire tro_reached_zero_s2;
  wire tro_dup_s2;
  wire [LEN_W-1:0] tro_skip_s2;
  wire tro_hold_block_s2;
  wire tro_pos_found_s2;
  wire [1:0] tro_pos_s2;
  wire [63:0] tro_e_dist_s2 = tro_ahead_s2[AH_DIST+:64];
  wire [15:0] tro_nearest_s2;

  mw_tro_held #(
      .LEN_W(LEN_W)
  ) u_held (
      .used        (tro_ahead_s2[AH_USED+:4]),
      .valid       (tro_ahead_s2[AH_VALID+:4]),
      .distance    (tro_e_dist_s2),
      .ends        (tro_ahead_s2[AH_ENDS+:68]),
      .closer      (tro_ahead_s2[AH_CLOSER+:16]),
      .longer      (tro_ahead_s2[AH_LONGER+:16]),
      .joins       (tro_ahead_s2[AH_JOINS+:16]),
      .from_next   (tro_ahead_s2[AH_FROM_NEXT]),
      .new_bytes   (tro_ahead_s2[AH_NEW_BYTES+:LEN_W]),
      .gap         (tro_start_diff_s2[15:0]),
      .len         (tro_len14_s2),
      .end_gap     (tro_end_diff_s2),
      .window      (tro_window_s2),
      .start_near  (tro_ahead_s2[AH_NEAR]),
      .cap         (tro_cap_s2),
      .lead        (tro_lead_s2),
      .cut         (tro_cut_s2),
      .skip        (tro_skip_s2),
      .covered     (tro_covered_s2),
      .overlap     (tro_held_overlap_s2),
      .reached     (tro_reached_s2),
      .reached_zero(tro_reached_zero_s2),
      .dup         (tro_dup_s2),
      .hold_block  (tro_hold_block_s2),
      .pos_found   (tro_pos_found_s2),
      .pos         (tro_pos_s2),
      .nearest     (tro_nearest_s2)
  );

  // Stage 3: registered for the decision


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
      tro_new_bytes_s3 <= tro_ahead_s2[AH_NEW_BYTES+:LEN_W];
      tro_in_order_s3 <= tro_in_order_s2;
      tro_end_after_s3 <= tro_end_after_s2;
      tro_window_s3 <= tro_window_s2;
      tro_trim_s3 <= tro_trim_s2;
      tro_fromq_s3 <= tro_fromq_s2;
      tro_cap <= tro_cap_s2;
      tro_lead <= tro_lead_s2;
      tro_cut <= tro_cut_s2;
      tro_covered <= tro_covered_s2;
      tro_held_overlap <= tro_held_overlap_s2;
      tro_reached <= tro_reached_s2;
      tro_reached_zero <= tro_reached_zero_s2;
      tro_dup <= tro_dup_s2;
      tro_skip <= tro_skip_s2;
      tro_hold_block <= tro_hold_block_s2;
      tro_pos_found <= tro_pos_found_s2;
      tro_pos <= tro_pos_s2;
      tro_e_dist <= tro_e_dist_s2;
      tro_nearest <= tro_nearest_s2;
    end
  end
  assign tro_q_in_flight = (tro_valid_s1 && tro_fromq_s1) || (tro_valid_s2 && tro_fromq_s2) ||
      (tro_valid_s3 && tro_fromq_s3);

endmodule
