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

  output wire [1:0] evt;

  // Placeholder until the unit is built
  assign up_ready = dn_ready;
  assign dn_valid = up_valid;
  assign dn_type = up_type;
  assign dn_slot = up_slot;
  assign dn_flow = up_flow;
  assign dn_tag = up_tag;
  assign dn_data = up_data;
  assign evt = 2'd0;

endmodule
