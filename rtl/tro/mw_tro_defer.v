// Deferred queue of mw_tro: whole packets of a draining slot, START and END together
module mw_tro_defer (
    clk,
    rst_n,
    tro_valid_s3,
    tro_fire_s3,
    tro_type_s3,
    tro_record_s3,
    tro_defer_start,
    tro_q_pop,
    tro_defer_s3,
    tro_defer_room,
    tro_q_valid,
    tro_q_record,
    tro_q_count
);
  // Each drain defers the packets that pass mw_flw's lookup before its mark
  // does, at most 7, so the queue keeps 8 packets a drain
  parameter integer DEFER_RECORDS = 64;

  `include "mw_stream.vh"

  localparam integer REC_W = REC_TYPE_W + REC_SLOT_W + REC_FLOW_W + REC_TAG_W + REC_DATA_W;
  localparam integer DEFER_ADDR_W = $clog2(DEFER_RECORDS);

  input wire clk;
  input wire rst_n;
  input wire tro_valid_s3;
  input wire tro_fire_s3;
  input wire [REC_TYPE_W-1:0] tro_type_s3;
  input wire [REC_W-1:0] tro_record_s3;
  input wire tro_defer_start;
  input wire tro_q_pop;
  output wire tro_defer_s3;
  output wire tro_defer_room;
  output wire tro_q_valid;
  output wire [REC_W-1:0] tro_q_record;
  output wire [DEFER_ADDR_W:0] tro_q_count;

  wire tro_start_s3 = (tro_type_s3 == REC_START);
  wire tro_end_s3 = (tro_type_s3 == REC_END);

  // The END follows its START into the queue
  reg  tro_defer_end;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tro_defer_end <= 1'b0;
    end else if (tro_fire_s3 && tro_start_s3) begin
      tro_defer_end <= tro_defer_start;
    end
  end

  assign tro_defer_s3 = tro_valid_s3 && ((tro_start_s3 && tro_defer_start) ||
                                         (tro_end_s3 && tro_defer_end));

  mw_fifo_ram #(
      .WIDTH (REC_W),
      .DEPTH (DEFER_RECORDS),
      .ADDR_W(DEFER_ADDR_W),
      .CNT_W (DEFER_ADDR_W + 1)
  ) u_queue (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(tro_fire_s3 && tro_defer_s3),
      .wr_ready(tro_defer_room),
      .wr_data (tro_record_s3),
      .rd_valid(tro_q_valid),
      .rd_ready(tro_q_pop),
      .rd_data (tro_q_record),
      .count   (tro_q_count)
  );

endmodule
