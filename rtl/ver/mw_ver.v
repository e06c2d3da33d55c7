module mw_ver (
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
    dn_ctl_valid,
    dn_type,
    dn_slot,
    dn_flow,
    dn_tag,
    dn_data,
    dn_lane_valid,
    dn_lane,
    tbl_valid,
    tbl_id,
    tbl_bank,
    tbl_addr,
    tbl_data,
    init_done,
    evt
);
  parameter integer SLOTS = 8192;

  `include "mw_stream.vh"
  `include "mw_ctx.vh"
  `include "mw_tbl.vh"

  input wire clk;
  input wire rst_n;

  // Records and payload beats from mw_anc
  input wire up_valid;
  output wire up_ready;
  input wire up_ctl_valid;
  input wire [REC_TYPE_W-1:0] up_type;
  input wire [REC_SLOT_W-1:0] up_slot;
  input wire [REC_FLOW_W-1:0] up_flow;
  input wire [REC_TAG_W-1:0] up_tag;
  input wire [REC_DATA_W-1:0] up_data;
  input wire up_lane_valid;
  input wire [PL_W-1:0] up_lane;

  // Records and content events to mw_rul
  output wire dn_valid;
  input wire dn_ready;
  output wire dn_ctl_valid;
  output wire [REC_TYPE_W-1:0] dn_type;
  output wire [REC_SLOT_W-1:0] dn_slot;
  output wire [REC_FLOW_W-1:0] dn_flow;
  output wire [REC_TAG_W-1:0] dn_tag;
  output wire [REC_DATA_W-1:0] dn_data;
  output wire dn_lane_valid;
  output wire [MT_W-1:0] dn_lane;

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
  assign dn_ctl_valid = up_ctl_valid;
  assign dn_type = up_type;
  assign dn_slot = up_slot;
  assign dn_flow = up_flow;
  assign dn_tag = up_tag;
  assign dn_data = up_data;
  assign dn_lane_valid = 1'b0;
  assign dn_lane = {MT_W{1'b0}};
  assign init_done = 1'b1;
  assign evt = 4'd0;

endmodule
