// Checker of the header classifier: handshakes, result FIFO credit and list shape

module mw_hcl_chk #(
    parameter int STAGES = 36,
    parameter int CNT_W  = 7,
    parameter int SLOT_W = 13,
    parameter int FLOW_W = 24,
    parameter int TAG_W  = 8
) (
    input logic clk,
    input logic rst_n,

    input logic              up_valid,
    input logic              up_ready,
    input logic [       2:0] up_type,
    input logic              dn_valid,
    input logic              dn_ready,
    input logic [       2:0] dn_type,
    input logic [SLOT_W-1:0] dn_slot,
    input logic [FLOW_W-1:0] dn_flow,
    input logic [ TAG_W-1:0] dn_tag,
    input logic [    1023:0] dn_data,
    input logic [       1:0] evt,

    // Internal: pipeline and FIFOs
    input logic [STAGES-1:0] stage_valid,
    input logic              result_push,
    input logic              result_ready,
    input logic [ CNT_W-1:0] record_count,
    input logic [ CNT_W-1:0] result_count,
    input logic              head_classified
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  `include "mw_stream.vh"

  localparam logic [2:0] RecStart = REC_START;
  localparam int HdrCntLsb = ST_HDR_CNT_LSB;
  localparam int HdrOvfLsb = ST_HDR_OVF_LSB;
  localparam int HoActLsb = ST_HO_ACT_LSB;
  localparam int HoRuleLsb = ST_HO_RULE_LSB;
  localparam int HoValidLsb = ST_HO_VALID_LSB;
  localparam int HdrGroupLsb = ST_HDR_GROUP_LSB;
  localparam int HdrIdsLsb = ST_HDR_IDS_LSB;

  logic dn_fire;
  logic [4:0] count;
  logic ids_ordered;
  logic tail_zero;

  assign dn_fire = dn_valid && dn_ready;
  assign count   = dn_data[HdrCntLsb+:5];

  // Listed IDs strictly increase, entries past the count are zero
  always_comb begin
    ids_ordered = 1'b1;
    tail_zero   = 1'b1;
    for (int k = 0; k < 16; k++) begin
      if (k + 1 < int'(count) && dn_data[HdrIdsLsb+12*k+:12] >= dn_data[HdrIdsLsb+12*(k+1)+:12]) begin
        ids_ordered = 1'b0;
      end
      if (k >= int'(count) && dn_data[HdrIdsLsb+12*k+:12] != 12'd0) begin
        tail_zero = 1'b0;
      end
    end
  end

  // Nothing moves during reset
  a_quiet_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !up_ready && !dn_valid);

  // Input handshake, kept by the sender
  a_up_hold :
  assert property (up_valid && !up_ready |=> up_valid && $stable(up_type));

  // Output handshake
  a_dn_hold :
  assert property (dn_valid && !dn_ready |=> dn_valid && $stable(
      dn_type
  ) && $stable(
      dn_slot
  ) && $stable(
      dn_flow
  ) && $stable(
      dn_tag
  ) && $stable(
      dn_data
  ));

  // Every result has its record in the record FIFO, so the result FIFO cannot overflow
  a_result_credit :
  assert property (CNT_W'($countones(stage_valid)) + result_count <= record_count);
  a_result_room :
  assert property (result_push |-> result_ready);

  // Shape of a classified START
  a_list_count :
  assert property (dn_valid && dn_type == RecStart |-> count <= 5'd16);
  a_list_overflow_full :
  assert property (dn_valid && dn_type == RecStart && dn_data[HdrOvfLsb] |-> count == 5'd16);
  a_list_order :
  assert property (dn_valid && dn_type == RecStart |-> ids_ordered && tail_zero);
  a_list_group_empty :
  assert property (dn_valid && dn_type == RecStart && count == 5'd0 |->
      dn_data[HdrGroupLsb+:4] == 4'd0);
  a_ho_valid :
  assert property (dn_valid && dn_type == RecStart |->
      dn_data[HoValidLsb] == (dn_data[HoActLsb+:4] != 4'd0));
  a_ho_rule_empty :
  assert property (dn_valid && dn_type == RecStart && !dn_data[HoValidLsb] |->
      dn_data[HoRuleLsb+:12] == 12'd0);
  a_only_start_classified :
  assert property (dn_valid && head_classified |-> dn_type == RecStart);

  // Events only with a result
  a_evt_result :
  assert property (evt != 2'b00 |-> $past(result_push));

  // Coverage of the interesting results
  c_overflow :
  cover property (dn_fire && dn_type == RecStart && dn_data[HdrOvfLsb]);
  c_ho_match :
  cover property (dn_fire && dn_type == RecStart && dn_data[HoValidLsb]);
endmodule

bind mw_hcl mw_hcl_chk #(
    .STAGES(STAGES),
    .CNT_W (FIFO_CNT_W),
    .SLOT_W(REC_SLOT_W),
    .FLOW_W(REC_FLOW_W),
    .TAG_W (REC_TAG_W)
) u_mw_hcl_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .up_valid       (up_valid),
    .up_ready       (up_ready),
    .up_type        (up_type),
    .dn_valid       (dn_valid),
    .dn_ready       (dn_ready),
    .dn_type        (dn_type),
    .dn_slot        (dn_slot),
    .dn_flow        (dn_flow),
    .dn_tag         (dn_tag),
    .dn_data        (dn_data),
    .evt            (evt),
    .stage_valid    (stage_valid),
    .result_push    (stage_valid[RESULT_STAGE]),
    .result_ready   (res_wr_ready),
    .record_count   (rec_count),
    .result_count   (res_count),
    .head_classified(head_classified)
);
