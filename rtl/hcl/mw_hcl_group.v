// Header classifier for one group of 256 rules
//
// The four wide fields are searched in parallel, their interval indices read one 256-bit
// vector each, and the protocol and flag nibbles read four stride vectors. The AND of six of
// them is the vector without flags, which feeds the group's list of its first 16 rules, and
// the AND of all eight is ANDed with the action masks for the header-only result.
module mw_hcl_group (
    input wire clk,

    // Shared stage controls and field values
    input wire [       9:0] read_valid,
    input wire [       9:0] read_bank,
    input wire              valid_s20,
    input wire              bank_s20,
    input wire              valid_s21,
    input wire              bank_s21,
    input wire [128*10-1:0] src_compare,
    input wire [128*10-1:0] dst_compare,
    input wire [ 17*10-1:0] sport_compare,
    input wire [ 17*10-1:0] dport_compare,
    input wire [       7:0] proto_s20,
    input wire [       7:0] flags_s20,

    // Table writes, decoded for this group
    input wire         bound_wr_en,
    input wire [  1:0] bound_wr_field,
    input wire         vector_wr_en,
    input wire [  1:0] vector_wr_field,
    input wire         stride_wr_en,
    input wire [  1:0] stride_wr_stride,
    input wire [  3:0] action_wr_en,
    input wire         wr_bank,
    input wire [  9:0] wr_index,
    input wire [255:0] wr_data,

    // Header-only result at stage 23
    output reg [3:0] ho_act_s23,
    output reg       ho_alert_found_s23,
    output reg [7:0] ho_alert_index_s23,
    output reg       ho_any_found_s23,
    output reg [7:0] ho_any_index_s23,

    // First 16 rules at stage 30
    output wire [16*8-1:0] list_ids_s30,
    output wire [     4:0] list_count_s30,
    output wire            list_overflow_s30
);

  localparam integer FIELDS = 4;
  localparam integer STRIDES = 4;
  localparam integer ACTIONS = 4;
  localparam integer VECTOR_DEPTH = 1026;
  localparam [10:0] BANK_ONE_BASE = 11'd513;
  localparam integer ACTION_ALERT = 2;

  wire [  9:0] interval_s20                                [ 0:FIELDS-1];
  wire [255:0] vector_s21                                  [ 0:FIELDS-1];
  wire [255:0] stride_s21                                  [0:STRIDES-1];
  wire [255:0] mask_s22                                    [0:ACTIONS-1];
  wire [127:0] wr_address = wr_data[127:0];
  wire [ 16:0] wr_port = {|wr_data[127:16], wr_data[15:0]};

  reg  [255:0] plain_s22;
  reg  [255:0] flagged_s22;

  // Wide field searches
  mw_hcl_search #(
      .VALUE_W(128)
  ) u_search_src (
      .clk          (clk),
      .read_valid   (read_valid),
      .read_bank    (read_bank),
      .compare_value(src_compare),
      .wr_en        (bound_wr_en && bound_wr_field == 2'd0),
      .wr_bank      (wr_bank),
      .wr_index     (wr_index[8:0]),
      .wr_value     (wr_address),
      .interval_s20 (interval_s20[0])
  );

  mw_hcl_search #(
      .VALUE_W(128)
  ) u_search_dst (
      .clk          (clk),
      .read_valid   (read_valid),
      .read_bank    (read_bank),
      .compare_value(dst_compare),
      .wr_en        (bound_wr_en && bound_wr_field == 2'd1),
      .wr_bank      (wr_bank),
      .wr_index     (wr_index[8:0]),
      .wr_value     (wr_address),
      .interval_s20 (interval_s20[1])
  );

  mw_hcl_search #(
      .VALUE_W(17)
  ) u_search_sport (
      .clk          (clk),
      .read_valid   (read_valid),
      .read_bank    (read_bank),
      .compare_value(sport_compare),
      .wr_en        (bound_wr_en && bound_wr_field == 2'd2),
      .wr_bank      (wr_bank),
      .wr_index     (wr_index[8:0]),
      .wr_value     (wr_port),
      .interval_s20 (interval_s20[2])
  );

  mw_hcl_search #(
      .VALUE_W(17)
  ) u_search_dport (
      .clk          (clk),
      .read_valid   (read_valid),
      .read_bank    (read_bank),
      .compare_value(dport_compare),
      .wr_en        (bound_wr_en && bound_wr_field == 2'd3),
      .wr_bank      (wr_bank),
      .wr_index     (wr_index[8:0]),
      .wr_value     (wr_port),
      .interval_s20 (interval_s20[3])
  );

  genvar f;
  generate
    // Interval vectors, bank 1 placed after the 513 intervals of bank 0
    for (f = 0; f < FIELDS; f = f + 1) begin : g_vector
      wire [10:0] rd_addr = {1'b0, interval_s20[f]} + (bank_s20 ? BANK_ONE_BASE : 11'd0);
      wire [10:0] wr_addr = {1'b0, wr_index} + (wr_bank ? BANK_ONE_BASE : 11'd0);

      mw_ram_1r1w #(
          .WIDTH (256),
          .DEPTH (VECTOR_DEPTH),
          .ADDR_W(11)
      ) u_vector (
          .clk    (clk),
          .rd_en  (valid_s20),
          .rd_addr(rd_addr),
          .rd_data(vector_s21[f]),
          .wr_en  (vector_wr_en && vector_wr_field == f && wr_index <= 10'd512),
          .wr_addr(wr_addr),
          .wr_data(wr_data)
      );
    end

    // Protocol and flag strides
    for (f = 0; f < STRIDES; f = f + 1) begin : g_stride
      wire [3:0] nibble;

      if (f == 0) begin : g_proto_lo
        assign nibble = proto_s20[3:0];
      end else if (f == 1) begin : g_proto_hi
        assign nibble = proto_s20[7:4];
      end else if (f == 2) begin : g_flags_lo
        assign nibble = flags_s20[3:0];
      end else begin : g_flags_hi
        assign nibble = flags_s20[7:4];
      end

      mw_ram_1r1w #(
          .WIDTH (256),
          .DEPTH (32),
          .ADDR_W(5)
      ) u_stride (
          .clk    (clk),
          .rd_en  (valid_s20),
          .rd_addr({bank_s20, nibble}),
          .rd_data(stride_s21[f]),
          .wr_en  (stride_wr_en && stride_wr_stride == f),
          .wr_addr({wr_bank, wr_index[3:0]}),
          .wr_data(wr_data)
      );
    end

    // Action masks
    for (f = 0; f < ACTIONS; f = f + 1) begin : g_mask
      mw_ram_1r1w #(
          .WIDTH (256),
          .DEPTH (2),
          .ADDR_W(1)
      ) u_mask (
          .clk    (clk),
          .rd_en  (valid_s21),
          .rd_addr(bank_s21),
          .rd_data(mask_s22[f]),
          .wr_en  (action_wr_en[f]),
          .wr_addr(wr_bank),
          .wr_data(wr_data)
      );
    end
  endgenerate

  // Field AND
  always @(posedge clk) begin
    plain_s22 <= vector_s21[0] & vector_s21[1] & vector_s21[2] & vector_s21[3] &
        stride_s21[0] & stride_s21[1];
    flagged_s22 <= vector_s21[0] & vector_s21[1] & vector_s21[2] & vector_s21[3] &
        stride_s21[0] & stride_s21[1] & stride_s21[2] & stride_s21[3];
  end

  // Header-only rules of the group
  wire [255:0] alert_hits_s22 = flagged_s22 & mask_s22[ACTION_ALERT];
  wire [255:0] any_hits_s22 = flagged_s22 & (mask_s22[0] | mask_s22[1] | mask_s22[2] | mask_s22[3]);
  wire alert_found_s22;
  wire [7:0] alert_index_s22;
  wire any_found_s22;
  wire [7:0] any_index_s22;

  mw_hcl_first u_first_alert (
      .vec  (alert_hits_s22),
      .found(alert_found_s22),
      .index(alert_index_s22)
  );

  mw_hcl_first u_first_any (
      .vec  (any_hits_s22),
      .found(any_found_s22),
      .index(any_index_s22)
  );

  always @(posedge clk) begin
    ho_act_s23[0] <= |(flagged_s22 & mask_s22[0]);
    ho_act_s23[1] <= |(flagged_s22 & mask_s22[1]);
    ho_act_s23[2] <= alert_found_s22;
    ho_act_s23[3] <= |(flagged_s22 & mask_s22[3]);
    ho_alert_found_s23 <= alert_found_s22;
    ho_alert_index_s23 <= alert_index_s22;
    ho_any_found_s23 <= any_found_s22;
    ho_any_index_s23 <= any_index_s22;
  end

  // First 16 rules of the group
  mw_hcl_list u_list (
      .clk         (clk),
      .vec_s22     (plain_s22),
      .ids_s30     (list_ids_s30),
      .count_s30   (list_count_s30),
      .overflow_s30(list_overflow_s30)
  );

endmodule
