module mw_rul (
    clk,
    rst_n,
    up_valid,
    up_ready,
    up_ctl_valid,
    up_type,
    up_slot,
    up_flow,
    up_tag,
    up_data,
    up_lane_valid,
    up_lane,
    dn_valid,
    dn_ready,
    dn_type,
    dn_slot,
    dn_flow,
    dn_tag,
    dn_data,
    stg_valid,
    stg_handler,
    stg_line,
    stg_data,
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
    set_base,
    tbl_valid,
    tbl_id,
    tbl_bank,
    tbl_addr,
    tbl_data,
    init_done,
    evt
);
  parameter integer SLOTS = 8192;
  parameter integer HANDLERS = 64;

  `include "mw_stream.vh"
  `include "mw_ctx.vh"
  `include "mw_tbl.vh"
  `include "mw_mem_if.vh"

  input wire clk;
  input wire rst_n;

  // Records and content events from mw_ver
  input wire up_valid;
  output wire up_ready;
  input wire up_ctl_valid;
  input wire [REC_TYPE_W-1:0] up_type;
  input wire [REC_SLOT_W-1:0] up_slot;
  input wire [REC_FLOW_W-1:0] up_flow;
  input wire [REC_TAG_W-1:0] up_tag;
  input wire [REC_DATA_W-1:0] up_data;
  input wire up_lane_valid;
  input wire [MT_W-1:0] up_lane;

  // Records to mw_vdt
  output wire dn_valid;
  input wire dn_ready;
  output wire [REC_TYPE_W-1:0] dn_type;
  output wire [REC_SLOT_W-1:0] dn_slot;
  output wire [REC_FLOW_W-1:0] dn_flow;
  output wire [REC_TAG_W-1:0] dn_tag;
  output wire [REC_DATA_W-1:0] dn_data;

  // Matched-set lines from mw_flw
  input wire stg_valid;
  input wire [5:0] stg_handler;
  input wire [1:0] stg_line;
  input wire [DRAM_DATA_W-1:0] stg_data;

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

  input wire [DRAM_ADDR_W-1:0] set_base;

  // Table writes
  input wire tbl_valid;
  input wire [TBL_ID_W-1:0] tbl_id;
  input wire tbl_bank;
  input wire [TBL_ADDR_W-1:0] tbl_addr;
  input wire [TBL_DATA_W-1:0] tbl_data;

  output wire init_done;
  output wire [3:0] evt;

  assign up_ready = dn_ready;
  assign dn_valid = up_valid & up_ctl_valid;
  assign dn_type = up_type;
  assign dn_slot = up_slot;
  assign dn_flow = up_flow;
  assign dn_tag = up_tag;
  assign dn_data = up_data;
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
  assign init_done = 1'b1;
  assign evt = 4'd0;

endmodule
