// Bound checker of mw_rul: handshakes, write-back bursts, check issue and set bounds
module mw_rul_chk (
    input logic          clk,
    input logic          rst_n,
    input logic          up_valid,
    input logic          up_ready,
    input logic          up_ctl_valid,
    input logic [   2:0] up_type,
    input logic          up_lane_valid,
    input logic          dn_valid,
    input logic          dn_ready,
    input logic [   2:0] dn_type,
    input logic [  12:0] dn_slot,
    input logic [  23:0] dn_flow,
    input logic [   7:0] dn_tag,
    input logic [1023:0] dn_data,
    input logic          mem_rd_valid,
    input logic          mem_wr_valid,
    input logic          mem_wr_ready,
    input logic [  39:0] mem_wr_addr,
    input logic [   7:0] mem_wr_len,
    input logic          mem_wdat_valid,
    input logic          mem_wdat_ready,
    input logic          mem_wdat_last,
    input logic [ 511:0] mem_wdat_data,
    input logic          mem_b_valid,
    input logic          init_done,
    input logic [   7:0] evt,
    input logic          s2_valid,
    input logic          s2_has_check,
    input logic [   3:0] s2_index,
    input logic [   4:0] s2_len,
    input logic          s2_evict,
    input logic          s2_leave,
    input logic          wb_load,
    input logic          s3_rec,
    input logic          s4_rec,
    input logic          out_move,
    input logic          slot_write,
    input logic [   5:0] next_set_count,
    input logic [   4:0] next_hdr_count,
    input logic          mod_hold,
    input logic          s4_mod_check,
    input logic          list_next_rd
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  localparam logic [2:0] RecStart = 3'd0;
  localparam logic [2:0] RecEnd = 3'd1;

  // Output handshake
  a_dn_hold :
  assert property (dn_valid && !dn_ready |=> dn_valid);
  a_dn_stable :
  assert property (dn_valid && !dn_ready |=> $stable({dn_type, dn_slot, dn_flow, dn_tag, dn_data}));

  // Nothing taken before the slice sweep is done
  a_ready_after_init :
  assert property (!init_done |-> !up_ready);

  // Input framing: lane beats share a beat with START or END only, and stay in a packet
  logic in_packet;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_packet <= 1'b0;
    end else if (up_valid && up_ready && up_ctl_valid) begin
      if (up_type == RecStart) in_packet <= 1'b1;
      else if (up_type == RecEnd) in_packet <= 1'b0;
    end
  end

  m_up_lane_no_token :
  assume property (up_valid && up_ctl_valid && up_lane_valid |-> up_type == RecStart || up_type == RecEnd);
  m_up_lane_in_packet :
  assume property (up_valid && up_lane_valid && !up_ctl_valid |-> in_packet);

  // Output framing: a START and its END alternate
  logic out_packet;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_packet <= 1'b0;
    end else if (dn_valid && dn_ready) begin
      if (dn_type == RecStart) out_packet <= 1'b1;
      else if (dn_type == RecEnd) out_packet <= 1'b0;
    end
  end

  a_dn_start_outside :
  assert property (dn_valid && dn_type == RecStart |-> !out_packet);
  a_dn_end_inside :
  assert property (dn_valid && dn_type == RecEnd |-> out_packet);
  a_dn_token_outside :
  assert property (dn_valid && dn_type != RecStart && dn_type != RecEnd |-> !out_packet);

  // DRAM client: no reads, write request and data held until taken
  a_no_read :
  assert property (!mem_rd_valid);
  a_wr_hold :
  assert property (mem_wr_valid && !mem_wr_ready |=> mem_wr_valid && $stable(
      {mem_wr_addr, mem_wr_len}
  ));
  a_wdat_hold :
  assert property (mem_wdat_valid && !mem_wdat_ready |=> mem_wdat_valid && $stable(
      {mem_wdat_last, mem_wdat_data}
  ));
  a_wr_aligned :
  assert property (mem_wr_valid |-> mem_wr_addr[5:0] == 6'd0 && mem_wr_len <= 8'd3);
  a_wr_in_set_area :
  assert property (mem_wr_valid |-> {2'b00, mem_wr_addr[7:6]} + mem_wr_len[3:0] <= 4'd3);

  // Data beats follow their request, and every B answers a write
  logic [7:0] bursts_open;
  logic [7:0] writes_open;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bursts_open <= 8'd0;
      writes_open <= 8'd0;
    end else begin
      bursts_open <= bursts_open + 8'(mem_wr_valid && mem_wr_ready) -
          8'(mem_wdat_valid && mem_wdat_ready && mem_wdat_last);
      writes_open <= writes_open + 8'(mem_wr_valid && mem_wr_ready) - 8'(mem_b_valid);
    end
  end

  a_wdat_after_request :
  assert property (mem_wdat_valid |-> bursts_open != 8'd0 || (mem_wr_valid && mem_wr_ready));
  m_b_after_write :
  assume property (mem_b_valid |-> writes_open != 8'd0);

  // Check issue stays inside the rule list
  a_index_in_list :
  assert property (s2_valid && s2_has_check |-> {1'b0, s2_index} < s2_len && s2_len <= 5'd16);
  // An EVICT that starts a write-back leaves only after mw_mem took the request
  logic wb_pending;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_pending <= 1'b0;
    end else if (wb_load) begin
      wb_pending <= 1'b1;
    end else if (mem_wr_valid && mem_wr_ready) begin
      wb_pending <= 1'b0;
    end
  end

  a_evict_waits_for_request :
  assert property (s2_valid && s2_evict && s2_leave |-> !wb_pending && !wb_load);
  a_one_write_back :
  assert property (wb_load |-> !wb_pending && !mem_wdat_valid);

  // Set and header counts within their limits
  a_set_count :
  assert property (slot_write |-> next_set_count <= 6'd32);
  a_hdr_count :
  assert property (slot_write |-> next_hdr_count <= 5'd16);

  // A match is a passing check, an overflow belongs to a content event
  a_match_is_check :
  assert property (evt[2] |-> evt[1]);
  a_overflow_is_event :
  assert property (evt[3] |-> evt[0]);

  // A modifier check holds s4 for at most eight contents plus two cycles
  logic [3:0] hold_cycles;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_cycles <= 4'd0;
    end else begin
      hold_cycles <= mod_hold ? hold_cycles + 4'd1 : 4'd0;
    end
  end

  a_mod_hold_bounded :
  assert property (mod_hold |-> hold_cycles < 4'd10);
  a_hold_only_for_modifiers :
  assert property (mod_hold |-> s4_mod_check);
  a_mod_check_is_check :
  assert property (evt[4] |-> evt[1]);
  a_list_read_one_later :
  assert property (list_next_rd |=> evt[5]);
  a_shared_reads_in_s2 :
  assert property (evt[6] || evt[7] |-> $past(s2_valid && !s2_has_check));
  a_next_list_mid_event :
  assert property (list_next_rd |-> s2_valid && s2_has_check && !s2_leave);

  // Records move in order through the pipeline
  a_no_record_lost :
  assert property (s3_rec && out_move |=> s4_rec);
  a_stall_holds :
  assert property (s3_rec && !out_move |=> s3_rec);

endmodule

bind mw_rul mw_rul_chk u_mw_rul_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .up_valid      (up_valid),
    .up_ready      (up_ready),
    .up_ctl_valid  (up_ctl_valid),
    .up_type       (up_type),
    .up_lane_valid (up_lane_valid),
    .dn_valid      (dn_valid),
    .dn_ready      (dn_ready),
    .dn_type       (dn_type),
    .dn_slot       (dn_slot),
    .dn_flow       (dn_flow),
    .dn_tag        (dn_tag),
    .dn_data       (dn_data),
    .mem_rd_valid  (mem_rd_valid),
    .mem_wr_valid  (mem_wr_valid),
    .mem_wr_ready  (mem_wr_ready),
    .mem_wr_addr   (mem_wr_addr),
    .mem_wr_len    (mem_wr_len),
    .mem_wdat_valid(mem_wdat_valid),
    .mem_wdat_ready(mem_wdat_ready),
    .mem_wdat_last (mem_wdat_last),
    .mem_wdat_data (mem_wdat_data),
    .mem_b_valid   (mem_b_valid),
    .init_done     (init_done),
    .evt           (evt),
    .s2_valid      (s2_valid),
    .s2_has_check  (s2_has_check),
    .s2_index      (s2_index),
    .s2_len        (s2_len),
    .s2_evict      (s2_evict),
    .s2_leave      (s2_leave),
    .wb_load       (s2_ops && s2_evict && wb_need),
    .s3_rec        (s3_rec),
    .s4_rec        (s4_rec),
    .out_move      (out_move),
    .slot_write    (slot_wr && init_done),
    .next_set_count(next_slice[208:203]),
    .next_hdr_count(next_slice[8:4]),
    .mod_hold      (mod_hold),
    .s4_mod_check  (s4_mod_check),
    .list_next_rd  (list_next_rd)
);
