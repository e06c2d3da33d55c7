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
    tro_in_order_s3,
    tro_end_after_s3,
    tro_window_s3,
    tro_trim_s3,
    tro_fromq_s3,
    tro_cap,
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
  output reg tro_in_order_s3;
  output reg tro_end_after_s3;
  output reg tro_window_s3;
  output reg [LEN_W-1:0] tro_trim_s3;
  output reg tro_fromq_s3;
  output reg [LEN_W-1:0] tro_cap;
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

  // The record one ahead may write this slot in this very cycle
  assign tro_index_s2 = tro_slot_s2[SLOT_W-1:0];
  wire [SLICE_W-1:0] tro_slice_s2 = tro_fwd_s2 ? tro_wr_data : tro_slice_reg_s2;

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
  wire [LEN_W-1:0] tro_skip_s2;
  wire tro_hold_block_s2;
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
      .from_next   (tro_in_order_s2 || tro_start_diff_s2[SEQ_W-1]),
      .new_bytes   (tro_new_bytes_s2),
      .gap         (tro_start_diff_s2[15:0]),
      .len         (tro_len14_s2),
      .end_gap     (tro_end_diff_s2[15:0]),
      .window      (tro_window_s2),
      .start_near  (tro_start_diff_s2[SEQ_W-1:16] == {(SEQ_W - 16) {1'b0}}),
      .cap         (tro_cap_s2),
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
      .distance    (tro_e_dist_s2),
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
