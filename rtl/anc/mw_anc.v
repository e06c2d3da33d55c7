// Anchor scanner. Scanned packets are read from the packet buffer as their
// cells fill, realigned to 32-byte beats behind the flow's 15-byte tail, and
// every 4-, 8- and 16-byte window is looked up in its class's Bloom filter.
// Records pass through a queue and meet their beats again in the sequencer,
// which also keeps the tail slice of every cache slot.
module mw_anc (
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
    dn_ctl_valid,
    dn_type,
    dn_slot,
    dn_flow,
    dn_tag,
    dn_data,
    dn_lane_valid,
    dn_lane,
    pbf_req_valid,
    pbf_req_ready,
    pbf_req_cell,
    pbf_rsp_valid,
    pbf_rsp_data,
    pbf_rsp_next,
    pbf_cur_handle,
    pbf_cur_bytes,
    pbf_cur_active,
    tbl_valid,
    tbl_id,
    tbl_bank,
    tbl_addr,
    tbl_data,
    init_done,
    evt
);
  parameter integer SLOTS = 8192;
  parameter integer REPLICAS = 32;
  parameter integer REC_DEPTH = 16;
  parameter integer CELL_DEPTH = 4;

  `include "mw_stream.vh"
  `include "mw_ctx.vh"
  `include "mw_tbl.vh"
  `include "mw_mem_if.vh"
  `include "mw_anc_defs.vh"

  input wire clk;
  input wire rst_n;

  // Records from mw_tro
  input wire up_valid;
  output wire up_ready;
  input wire [REC_TYPE_W-1:0] up_type;
  input wire [REC_SLOT_W-1:0] up_slot;
  input wire [REC_FLOW_W-1:0] up_flow;
  input wire [REC_TAG_W-1:0] up_tag;
  input wire [REC_DATA_W-1:0] up_data;

  // Records and payload beats to mw_ver
  output wire dn_valid;
  input wire dn_ready;
  output wire dn_ctl_valid;
  output wire [REC_TYPE_W-1:0] dn_type;
  output wire [REC_SLOT_W-1:0] dn_slot;
  output wire [REC_FLOW_W-1:0] dn_flow;
  output wire [REC_TAG_W-1:0] dn_tag;
  output wire [REC_DATA_W-1:0] dn_data;
  output wire dn_lane_valid;
  output wire [PL_W-1:0] dn_lane;

  // Packet buffer reads
  output wire pbf_req_valid;
  input wire pbf_req_ready;
  output wire [HANDLE_W-1:0] pbf_req_cell;
  input wire pbf_rsp_valid;
  input wire [PBF_CELL_W-1:0] pbf_rsp_data;
  input wire [HANDLE_W-1:0] pbf_rsp_next;
  input wire [HANDLE_W-1:0] pbf_cur_handle;
  input wire [LEN_W-1:0] pbf_cur_bytes;
  input wire pbf_cur_active;

  // Table writes
  input wire tbl_valid;
  input wire [TBL_ID_W-1:0] tbl_id;
  // Bloom filters have no shadow bank, so the bank bit is not used
  /* verilator lint_off UNUSEDSIGNAL */
  input wire tbl_bank;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [TBL_ADDR_W-1:0] tbl_addr;
  input wire [TBL_DATA_W-1:0] tbl_data;

  output wire init_done;
  output wire [1:0] evt;

  localparam integer REC_ADDR_W = $clog2(REC_DEPTH);
  localparam integer REC_COUNT_W = $clog2(REC_DEPTH + 1);
  localparam integer DESC_DEPTH = REC_DEPTH / 2;
  localparam integer DESC_COUNT_W = $clog2(DESC_DEPTH + 1);
  localparam integer DESC_W = HANDLE_W + 2 * ANC_POS_W;

  reg anc_running;
  reg in_scan;

  wire rec_wr_ready;
  wire desc_wr_ready;
  wire end_wr_ready;
  wire [REC_COUNT_W-1:0] rec_count_unused;
  wire [DESC_COUNT_W-1:0] desc_count_unused;
  wire [DESC_COUNT_W-1:0] end_count_unused;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      anc_running <= 1'b0;
    end else begin
      anc_running <= 1'b1;
    end
  end

  assign init_done = anc_running;

  // Input records
  assign up_ready  = rec_wr_ready && desc_wr_ready && end_wr_ready;
  wire in_fire = up_valid && up_ready;
  wire in_start = (up_type == REC_START);
  wire in_end = (up_type == REC_END);
  wire [ST_FLW_STAT_W-1:0] in_flw_stat = up_data[ST_FLW_STAT_LSB+:ST_FLW_STAT_W];
  wire in_scan_start = in_start && (up_data[ST_TRO_ACT_LSB+:ST_TRO_ACT_W] == TRO_SCAN) &&
      (in_flw_stat != FLW_NONE);
  wire in_rec_scan = in_start ? in_scan_start : (in_end && in_scan);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_scan <= 1'b0;
    end else if (in_fire && in_start) begin
      in_scan <= in_scan_start;
    end
  end

  // Scan range in frame bytes
  wire [ANC_POS_W-1:0] in_pay_off = {
    {(ANC_POS_W - ST_PAY_OFF_W) {1'b0}}, up_data[ST_PAY_OFF_LSB+:ST_PAY_OFF_W]
  };
  wire [ANC_POS_W-1:0] in_scan_off = {
    {(ANC_POS_W - LEN_W) {1'b0}}, up_data[ST_SCAN_OFF_LSB+:LEN_W]
  };
  wire [ANC_POS_W-1:0] in_scan_len = {
    {(ANC_POS_W - LEN_W) {1'b0}}, up_data[ST_SCAN_LEN_LSB+:LEN_W]
  };
  wire [ANC_POS_W-1:0] in_first = in_pay_off + in_scan_off;
  wire [ANC_POS_W-1:0] in_stop = in_first + in_scan_len;
  wire [DESC_W-1:0] in_desc = {in_stop, in_first, up_data[ST_HANDLE_LSB+:HANDLE_W]};

  wire rec_valid;
  wire rec_ready;
  wire [ANC_REC_W-1:0] rec_data;

  mw_fifo_ram #(
      .WIDTH (ANC_REC_W),
      .DEPTH (REC_DEPTH),
      .ADDR_W(REC_ADDR_W),
      .CNT_W (REC_COUNT_W)
  ) u_records (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(in_fire),
      .wr_ready(rec_wr_ready),
      .wr_data ({in_rec_scan, up_tag, up_flow, up_slot, up_type, up_data}),
      .rd_valid(rec_valid),
      .rd_ready(rec_ready),
      .rd_data (rec_data),
      .count   (rec_count_unused)
  );

  // Scan descriptors and END lengths for the fetcher
  wire desc_valid;
  wire desc_ready;
  wire [DESC_W-1:0] desc_data;
  wire end_valid;
  wire [LEN_W-1:0] end_len;

  mw_fifo #(
      .WIDTH(DESC_W),
      .DEPTH(DESC_DEPTH),
      .CNT_W(DESC_COUNT_W)
  ) u_desc (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(in_fire && in_scan_start),
      .wr_ready(desc_wr_ready),
      .wr_data (in_desc),
      .rd_valid(desc_valid),
      .rd_ready(desc_ready),
      .rd_data (desc_data),
      .count   (desc_count_unused)
  );

  mw_fifo #(
      .WIDTH(LEN_W),
      .DEPTH(DESC_DEPTH),
      .CNT_W(DESC_COUNT_W)
  ) u_ends (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(in_fire && in_end && in_scan),
      .wr_ready(end_wr_ready),
      .wr_data (up_data[EN_FRAME_LEN_LSB+:LEN_W]),
      .rd_valid(end_valid),
      .rd_ready(desc_ready),
      .rd_data (end_len),
      .count   (end_count_unused)
  );

  // Cell reads
  wire cell_valid;
  wire cell_ready;
  wire [ANC_CELL_ENTRY_W-1:0] cell_data;

  mw_anc_fetch #(
      .CELL_DEPTH(CELL_DEPTH)
  ) u_fetch (
      .clk           (clk),
      .rst_n         (rst_n),
      .desc_valid    (desc_valid),
      .desc_ready    (desc_ready),
      .desc_handle   (desc_data[HANDLE_W-1:0]),
      .desc_start    (desc_data[HANDLE_W+:ANC_POS_W]),
      .desc_stop     (desc_data[HANDLE_W+ANC_POS_W+:ANC_POS_W]),
      .end_valid     (end_valid),
      .end_len       (end_len),
      .pbf_req_valid (pbf_req_valid),
      .pbf_req_ready (pbf_req_ready),
      .pbf_req_cell  (pbf_req_cell),
      .pbf_rsp_valid (pbf_rsp_valid),
      .pbf_rsp_data  (pbf_rsp_data),
      .pbf_rsp_next  (pbf_rsp_next),
      .pbf_cur_handle(pbf_cur_handle),
      .pbf_cur_bytes (pbf_cur_bytes),
      .pbf_cur_active(pbf_cur_active),
      .cell_valid    (cell_valid),
      .cell_ready    (cell_ready),
      .cell_data     (cell_data)
  );

  // Realignment
  wire beat_valid;
  wire beat_ready;
  wire [ANC_BEAT_W-1:0] beat_data;

  mw_anc_align u_align (
      .clk       (clk),
      .rst_n     (rst_n),
      .cell_valid(cell_valid),
      .cell_ready(cell_ready),
      .cell_data (cell_data),
      .beat_valid(beat_valid),
      .beat_ready(beat_ready),
      .beat_data (beat_data)
  );

  // Records and beats back in one stream
  wire item_credit;
  wire item_valid;
  wire [ANC_ITEM_W-1:0] item_data;

  mw_anc_seq #(
      .SLOTS(SLOTS)
  ) u_seq (
      .clk        (clk),
      .rst_n      (rst_n),
      .rec_valid  (rec_valid),
      .rec_ready  (rec_ready),
      .rec_data   (rec_data),
      .beat_valid (beat_valid),
      .beat_ready (beat_ready),
      .beat_data  (beat_data),
      .item_credit(item_credit),
      .item_valid (item_valid),
      .item_data  (item_data)
  );

  // Hash, Bloom lookup and output queue
  wire out_valid;
  wire [ANC_OUT_W-1:0] out_data;

  mw_anc_bloom #(
      .REPLICAS(REPLICAS)
  ) u_bloom (
      .clk        (clk),
      .rst_n      (rst_n),
      .item_valid (item_valid),
      .item_data  (item_data),
      .item_credit(item_credit),
      .out_valid  (out_valid),
      .out_ready  (dn_ready),
      .out_data   (out_data),
      .tbl_valid  (tbl_valid),
      .tbl_id     (tbl_id),
      .tbl_addr   (tbl_addr),
      .tbl_data   (tbl_data)
  );

  assign dn_valid = out_valid;
  assign dn_ctl_valid = out_valid && out_data[ANC_ITEM_CTL_VALID];
  assign dn_lane_valid = out_valid && out_data[ANC_ITEM_LANE_VALID];
  assign dn_type = out_data[ANC_REC_TYPE_LSB+:REC_TYPE_W];
  assign dn_slot = out_data[ANC_REC_SLOT_LSB+:REC_SLOT_W];
  assign dn_flow = out_data[ANC_REC_FLOW_LSB+:REC_FLOW_W];
  assign dn_tag = out_data[ANC_REC_TAG_LSB+:REC_TAG_W];
  assign dn_data = out_data[ANC_REC_DATA_LSB+:REC_DATA_W];
  assign dn_lane = out_data[ANC_ITEM_LANE_LSB+:PL_W];

  // Events: a beat with hits, a beat held by the verifier
  reg [1:0] anc_evt;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      anc_evt <= 2'd0;
    end else begin
      anc_evt[0] <= out_valid && dn_ready && out_data[ANC_ITEM_LANE_VALID] &&
          (|out_data[ANC_ITEM_LANE_LSB+PL_HITS_LSB+:PL_HITS_W]);
      anc_evt[1] <= out_valid && !dn_ready;
    end
  end
  assign evt = anc_evt;

endmodule
