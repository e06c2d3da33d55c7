// Header classifier
//
// Every record enters a record FIFO, and the key of each START with an IP header enters a
// fixed-latency classification pipeline (boundary searches, vectors, header list and
// header-only result) whose result lands in a result FIFO. At the output a classified START
// waits for its result and takes its header fields from it. We never stall the pipeline, so
// the result FIFO is as deep as the record FIFO and cannot overflow.
module mw_hcl (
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
    tbl_valid,
    tbl_id,
    tbl_bank,
    tbl_addr,
    tbl_data,
    evt
);
  parameter integer GROUPS = 16;
  parameter integer RECORD_DEPTH = 64;

  `include "mw_stream.vh"
  `include "mw_tbl.vh"

  input wire clk;
  input wire rst_n;

  // Records from mw_prs
  input wire up_valid;
  output wire up_ready;
  input wire [REC_TYPE_W-1:0] up_type;
  input wire [REC_SLOT_W-1:0] up_slot;
  input wire [REC_FLOW_W-1:0] up_flow;
  input wire [REC_TAG_W-1:0] up_tag;
  input wire [REC_DATA_W-1:0] up_data;

  // Records to mw_flw
  output wire dn_valid;
  input wire dn_ready;
  output wire [REC_TYPE_W-1:0] dn_type;
  output wire [REC_SLOT_W-1:0] dn_slot;
  output wire [REC_FLOW_W-1:0] dn_flow;
  output wire [REC_TAG_W-1:0] dn_tag;
  output wire [REC_DATA_W-1:0] dn_data;

  // Table writes
  input wire tbl_valid;
  input wire [TBL_ID_W-1:0] tbl_id;
  input wire tbl_bank;
  input wire [TBL_ADDR_W-1:0] tbl_addr;
  input wire [TBL_DATA_W-1:0] tbl_data;

  output reg [1:0] evt;

  // Pipeline stages
  localparam integer GROUP_BITS = $clog2(GROUPS);
  localparam integer RULE_BITS = GROUP_BITS + 8;
  localparam integer SEARCH_STAGES = 20;
  localparam integer HO_STAGE = 24;
  localparam integer LIST_STAGE = 30;
  localparam integer FINAL_STAGE = LIST_STAGE + GROUP_BITS;
  localparam integer RESULT_STAGE = FINAL_STAGE + 1;
  localparam integer STAGES = RESULT_STAGE + 1;

  // Record and result formats
  localparam integer REC_W = 1 + REC_TYPE_W + REC_SLOT_W + REC_FLOW_W + REC_TAG_W + REC_DATA_W;
  localparam integer LIST_W = HDR_LIST_N * HDR_ID_W;
  localparam integer RES_IDS_LSB = 0;
  localparam integer RES_COUNT_LSB = RES_IDS_LSB + LIST_W;
  localparam integer RES_OVERFLOW_LSB = RES_COUNT_LSB + ST_HDR_CNT_W;
  localparam integer RES_ACT_LSB = RES_OVERFLOW_LSB + 1;
  localparam integer RES_RULE_LSB = RES_ACT_LSB + ACT_W;
  localparam integer RES_VALID_LSB = RES_RULE_LSB + HDR_ID_W;
  localparam integer RES_GROUP_LSB = RES_VALID_LSB + 1;
  localparam integer RES_W = RES_GROUP_LSB + GROUP_W;
  localparam integer FIFO_ADDR_W = $clog2(RECORD_DEPTH);
  localparam integer FIFO_CNT_W = FIFO_ADDR_W + 1;
  localparam integer GROUP_TABLE_DEPTH = 2 * GROUPS * 256;

  localparam [7:0] PROTO_TCP = 8'd6;

  genvar g;
  genvar n;
  integer stage;
  integer group_index;
  integer ho_stage;

  // Input acceptance
  wire up_fire = up_valid && up_ready;
  wire classify = (up_type == REC_START) && up_data[ST_IP_VALID_LSB];
  wire rec_wr_ready;

  assign up_ready = rec_wr_ready;

  // Stage valid and bank
  reg [STAGES-1:0] stage_valid;
  reg [STAGES-1:0] stage_bank;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= {STAGES{1'b0}};
    end else begin
      stage_valid <= {stage_valid[STAGES-2:0], up_fire && classify};
    end
  end

  always @(posedge clk) begin
    stage_bank <= {stage_bank[STAGES-2:0], up_data[ST_EPOCH_LSB]};
  end

  // Field values along the search
  reg [127:0] src_pipe[0:SEARCH_STAGES-1];
  reg [127:0] dst_pipe[0:SEARCH_STAGES-1];
  reg [15:0] sport_pipe[0:SEARCH_STAGES-1];
  reg [15:0] dport_pipe[0:SEARCH_STAGES-1];
  reg [7:0] proto_pipe[0:SEARCH_STAGES];
  reg [7:0] flags_pipe[0:SEARCH_STAGES];

  wire [7:0] up_proto = up_data[ST_PROTO_LSB+:8];

  always @(posedge clk) begin
    src_pipe[0]   <= up_data[ST_SRC_IP_LSB+:128];
    dst_pipe[0]   <= up_data[ST_DST_IP_LSB+:128];
    sport_pipe[0] <= up_data[ST_SPORT_LSB+:16];
    dport_pipe[0] <= up_data[ST_DPORT_LSB+:16];
    proto_pipe[0] <= up_proto;
    flags_pipe[0] <= (up_proto == PROTO_TCP) ? up_data[ST_TCP_FLAGS_LSB+:8] : 8'd0;
    for (stage = 1; stage < SEARCH_STAGES; stage = stage + 1) begin
      src_pipe[stage]   <= src_pipe[stage-1];
      dst_pipe[stage]   <= dst_pipe[stage-1];
      sport_pipe[stage] <= sport_pipe[stage-1];
      dport_pipe[stage] <= dport_pipe[stage-1];
    end
    for (stage = 1; stage <= SEARCH_STAGES; stage = stage + 1) begin
      proto_pipe[stage] <= proto_pipe[stage-1];
      flags_pipe[stage] <= flags_pipe[stage-1];
    end
  end

  // Values at the compare stage of each level
  wire [128*10-1:0] src_compare;
  wire [128*10-1:0] dst_compare;
  wire [17*10-1:0] sport_compare;
  wire [17*10-1:0] dport_compare;

  wire [9:0] read_valid;
  wire [9:0] read_bank;

  generate
    for (n = 0; n < 10; n = n + 1) begin : g_compare
      assign read_valid[n] = stage_valid[2*n];
      assign read_bank[n] = stage_bank[2*n];
      assign src_compare[128*n+:128] = src_pipe[2*n+1];
      assign dst_compare[128*n+:128] = dst_pipe[2*n+1];
      assign sport_compare[17*n+:17] = {1'b0, sport_pipe[2*n+1]};
      assign dport_compare[17*n+:17] = {1'b0, dport_pipe[2*n+1]};
    end
  endgenerate

  // Registered table write
  reg wr_valid;
  reg [TBL_ID_W-1:0] wr_id;
  reg wr_bank;
  // Address bits above every table's fields are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  reg [TBL_ADDR_W-1:0] wr_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [TBL_DATA_W-1:0] wr_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid <= 1'b0;
    end else begin
      wr_valid <= tbl_valid;
    end
  end

  always @(posedge clk) begin
    if (tbl_valid) begin
      wr_id   <= tbl_id;
      wr_bank <= tbl_bank;
      wr_addr <= tbl_addr;
      wr_data <= tbl_data;
    end
  end

  wire wr_bound = wr_valid && wr_id == TBL_HCL_BOUND;
  wire wr_vector = wr_valid && wr_id == TBL_HCL_VECTOR;
  wire wr_stride = wr_valid && wr_id == TBL_HCL_STRIDE;
  wire wr_action = wr_valid && wr_id == TBL_HCL_ACTION;
  wire wr_group = wr_valid && wr_id == TBL_HCL_GROUP;
  wire [9:0] wr_index = wr_vector ? wr_addr[9:0] : (wr_bound ? {1'b0, wr_addr[8:0]} :
      {6'd0, wr_addr[3:0]});

  // Rule groups
  wire [ACT_W-1:0] group_ho_act[0:GROUPS-1];
  wire [GROUPS-1:0] group_alert_found;
  wire [7:0] group_alert_index[0:GROUPS-1];
  wire [GROUPS-1:0] group_any_found;
  wire [7:0] group_any_index[0:GROUPS-1];

  // Header lists as a merge tree, node 1 the root and node GROUPS + g the list of group g
  wire [LIST_W-1:0] node_ids[1:2*GROUPS-1];
  wire [ST_HDR_CNT_W-1:0] node_count[1:2*GROUPS-1];
  wire node_overflow[1:2*GROUPS-1];

  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_group
      wire [16*8-1:0] local_ids;
      wire [3:0] group_number = g;
      localparam integer ACTION_WORD = g / 2;

      mw_hcl_group u_group (
          .clk(clk),
          .read_valid(read_valid),
          .read_bank(read_bank),
          .valid_s20(stage_valid[SEARCH_STAGES]),
          .bank_s20(stage_bank[SEARCH_STAGES]),
          .valid_s21(stage_valid[SEARCH_STAGES+1]),
          .bank_s21(stage_bank[SEARCH_STAGES+1]),
          .src_compare(src_compare),
          .dst_compare(dst_compare),
          .sport_compare(sport_compare),
          .dport_compare(dport_compare),
          .proto_s20(proto_pipe[SEARCH_STAGES]),
          .flags_s20(flags_pipe[SEARCH_STAGES]),
          .bound_wr_en(wr_bound && wr_addr[14:11] == group_number),
          .bound_wr_field(wr_addr[10:9]),
          .vector_wr_en(wr_vector && wr_addr[15:12] == group_number),
          .vector_wr_field(wr_addr[11:10]),
          .stride_wr_en(wr_stride && wr_addr[9:6] == group_number),
          .stride_wr_stride(wr_addr[5:4]),
          .action_wr_en      ({4{wr_action && wr_addr[2:0] == ACTION_WORD[2:0]}} &
                               (4'b0001 << wr_addr[4:3])),
          .wr_bank(wr_bank),
          .wr_index(wr_index),
          .wr_data((wr_action && g % 2 == 1) ? wr_data[511:256] : wr_data[255:0]),
          .ho_act_s23(group_ho_act[g]),
          .ho_alert_found_s23(group_alert_found[g]),
          .ho_alert_index_s23(group_alert_index[g]),
          .ho_any_found_s23(group_any_found[g]),
          .ho_any_index_s23(group_any_index[g]),
          .list_ids_s30(local_ids),
          .list_count_s30(node_count[GROUPS+g]),
          .list_overflow_s30(node_overflow[GROUPS+g])
      );

      // Group-local indices become header IDs, and unused entries stay zero
      for (n = 0; n < HDR_LIST_N; n = n + 1) begin : g_id
        assign node_ids[GROUPS+g][HDR_ID_W*n+:HDR_ID_W] =
            (n < node_count[GROUPS+g]) ? {group_number, local_ids[8*n+:8]} : {HDR_ID_W{1'b0}};
      end
    end

    for (n = 1; n < GROUPS; n = n + 1) begin : g_merge
      mw_hcl_merge u_merge (
          .clk          (clk),
          .low_ids      (node_ids[2*n]),
          .low_count    (node_count[2*n]),
          .low_overflow (node_overflow[2*n]),
          .high_ids     (node_ids[2*n+1]),
          .high_count   (node_count[2*n+1]),
          .high_overflow(node_overflow[2*n+1]),
          .ids          (node_ids[n]),
          .count        (node_count[n]),
          .overflow     (node_overflow[n])
      );
    end
  endgenerate

  // Header-only result across groups
  reg [  ACT_W-1:0] ho_act_any;
  reg [GROUP_W-1:0] alert_group;
  reg [GROUP_W-1:0] any_group;

  always @* begin
    ho_act_any  = {ACT_W{1'b0}};
    alert_group = {GROUP_W{1'b0}};
    any_group   = {GROUP_W{1'b0}};
    for (group_index = GROUPS - 1; group_index >= 0; group_index = group_index - 1) begin
      ho_act_any = ho_act_any | group_ho_act[group_index];
      if (group_alert_found[group_index]) begin
        alert_group = group_index[GROUP_W-1:0];
      end
      if (group_any_found[group_index]) begin
        any_group = group_index[GROUP_W-1:0];
      end
    end
  end

  reg [ACT_W-1:0] ho_act_pipe[HO_STAGE:RESULT_STAGE];
  reg [HDR_ID_W-1:0] ho_rule_pipe[HO_STAGE:RESULT_STAGE];

  always @(posedge clk) begin
    ho_act_pipe[HO_STAGE] <= ho_act_any;
    ho_rule_pipe[HO_STAGE] <= (|group_alert_found) ?
        {alert_group, group_alert_index[alert_group[GROUP_BITS-1:0]]} :
        {any_group, group_any_index[any_group[GROUP_BITS-1:0]]};
    for (ho_stage = HO_STAGE + 1; ho_stage <= RESULT_STAGE; ho_stage = ho_stage + 1) begin
      ho_act_pipe[ho_stage]  <= ho_act_pipe[ho_stage-1];
      ho_rule_pipe[ho_stage] <= ho_rule_pipe[ho_stage-1];
    end
  end

  // Rule group of the first header ID
  reg [LIST_W-1:0] list_ids;
  reg [ST_HDR_CNT_W-1:0] list_count;
  reg list_overflow;
  wire [GROUP_W-1:0] first_group;
  localparam integer RULE_LIMIT = GROUPS * 256;
  localparam [HDR_ID_W:0] RULE_END = RULE_LIMIT[HDR_ID_W:0];
  wire [RULE_BITS:0] group_wr_addr = {wr_bank, wr_addr[RULE_BITS-1:0]};
  wire [RULE_BITS:0] group_rd_addr = {stage_bank[FINAL_STAGE], node_ids[1][RULE_BITS-1:0]};

  mw_ram_1r1w #(
      .WIDTH (GROUP_W),
      .DEPTH (GROUP_TABLE_DEPTH),
      .ADDR_W(RULE_BITS + 1)
  ) u_group_table (
      .clk    (clk),
      .rd_en  (stage_valid[FINAL_STAGE]),
      .rd_addr(group_rd_addr),
      .rd_data(first_group),
      .wr_en  (wr_group && {1'b0, wr_addr[HDR_ID_W-1:0]} < RULE_END),
      .wr_addr(group_wr_addr),
      .wr_data(wr_data[GROUP_W-1:0])
  );

  always @(posedge clk) begin
    list_ids      <= node_ids[1];
    list_count    <= node_count[1];
    list_overflow <= node_overflow[1];
  end

  // Result
  wire [RES_W-1:0] result;

  assign result[RES_IDS_LSB+:LIST_W] = list_ids;
  assign result[RES_COUNT_LSB+:ST_HDR_CNT_W] = list_count;
  assign result[RES_OVERFLOW_LSB] = list_overflow;
  assign result[RES_ACT_LSB+:ACT_W] = ho_act_pipe[RESULT_STAGE];
  assign result[RES_RULE_LSB+:HDR_ID_W] = ho_rule_pipe[RESULT_STAGE];
  assign result[RES_VALID_LSB] = |ho_act_pipe[RESULT_STAGE];
  assign result[RES_GROUP_LSB+:GROUP_W] = (list_count == 0) ? {GROUP_W{1'b0}} : first_group;

  // Events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt <= 2'b00;
    end else begin
      evt[0] <= stage_valid[RESULT_STAGE] && list_overflow;
      evt[1] <= stage_valid[RESULT_STAGE] && (|ho_act_pipe[RESULT_STAGE]);
    end
  end

  // Record and result FIFOs
  wire rec_rd_valid;
  wire rec_rd_ready;
  wire [REC_W-1:0] rec_rd_data;
  // Counts and the result FIFO's ready are read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FIFO_CNT_W-1:0] rec_count;
  wire res_wr_ready;
  wire [FIFO_CNT_W-1:0] res_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire res_rd_valid;
  wire res_rd_ready;
  wire [RES_W-1:0] res_rd_data;

  mw_fifo_ram #(
      .WIDTH (REC_W),
      .DEPTH (RECORD_DEPTH),
      .ADDR_W(FIFO_ADDR_W),
      .CNT_W (FIFO_CNT_W)
  ) u_record_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(up_valid),
      .wr_ready(rec_wr_ready),
      .wr_data ({classify, up_type, up_slot, up_flow, up_tag, up_data}),
      .rd_valid(rec_rd_valid),
      .rd_ready(rec_rd_ready),
      .rd_data (rec_rd_data),
      .count   (rec_count)
  );

  mw_fifo_ram #(
      .WIDTH (RES_W),
      .DEPTH (RECORD_DEPTH),
      .ADDR_W(FIFO_ADDR_W),
      .CNT_W (FIFO_CNT_W)
  ) u_result_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(stage_valid[RESULT_STAGE]),
      .wr_ready(res_wr_ready),
      .wr_data (result),
      .rd_valid(res_rd_valid),
      .rd_ready(res_rd_ready),
      .rd_data (res_rd_data),
      .count   (res_count)
  );

  // Output merge
  wire head_classified = rec_rd_data[REC_W-1];
  wire head_start = dn_type == REC_START;
  reg [REC_DATA_W-1:0] head_data;

  assign {dn_type, dn_slot, dn_flow, dn_tag} = rec_rd_data[REC_W-2:REC_DATA_W];
  assign dn_valid = rec_rd_valid && (!head_classified || res_rd_valid);
  assign dn_data = head_data;
  assign rec_rd_ready = dn_valid && dn_ready;
  assign res_rd_ready = dn_valid && dn_ready && head_classified;

  // A START without an IP header leaves with an empty list and no header-only result
  always @* begin
    head_data = rec_rd_data[REC_DATA_W-1:0];
    if (head_start) begin
      head_data[ST_HDR_CNT_LSB+:ST_HDR_CNT_W] = {ST_HDR_CNT_W{1'b0}};
      head_data[ST_HDR_OVF_LSB] = 1'b0;
      head_data[ST_HO_ACT_LSB+:ACT_W] = {ACT_W{1'b0}};
      head_data[ST_HO_RULE_LSB+:HDR_ID_W] = {HDR_ID_W{1'b0}};
      head_data[ST_HO_VALID_LSB] = 1'b0;
      head_data[ST_HDR_GROUP_LSB+:GROUP_W] = {GROUP_W{1'b0}};
      head_data[ST_HDR_IDS_LSB+:ST_HDR_IDS_W] = {ST_HDR_IDS_W{1'b0}};
    end
    if (head_classified) begin
      head_data[ST_HDR_CNT_LSB+:ST_HDR_CNT_W] = res_rd_data[RES_COUNT_LSB+:ST_HDR_CNT_W];
      head_data[ST_HDR_OVF_LSB] = res_rd_data[RES_OVERFLOW_LSB];
      head_data[ST_HO_ACT_LSB+:ACT_W] = res_rd_data[RES_ACT_LSB+:ACT_W];
      head_data[ST_HO_RULE_LSB+:HDR_ID_W] = res_rd_data[RES_RULE_LSB+:HDR_ID_W];
      head_data[ST_HO_VALID_LSB] = res_rd_data[RES_VALID_LSB];
      head_data[ST_HDR_GROUP_LSB+:GROUP_W] = res_rd_data[RES_GROUP_LSB+:GROUP_W];
      head_data[ST_HDR_IDS_LSB+:ST_HDR_IDS_W] = res_rd_data[RES_IDS_LSB+:LIST_W];
    end
  end

endmodule
