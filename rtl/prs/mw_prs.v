module mw_prs (
    clk,
    rst_n,
    s_axis_tdata,
    s_axis_tkeep,
    s_axis_tlast,
    s_axis_tuser,
    s_axis_tvalid,
    s_axis_tready,
    rij_valid,
    rij_ready,
    rij_data,
    rij_keep,
    rij_last,
    rsv_valid,
    rsv_ready,
    rsv_cells,
    rsv_reinj,
    rsv_handle,
    wr_valid,
    wr_ready,
    wr_data,
    wr_last,
    wr_bytes,
    park_free,
    dn_valid,
    dn_ready,
    dn_type,
    dn_slot,
    dn_flow,
    dn_tag,
    dn_data,
    init_done,
    epoch,
    stamp,
    evt
);
  parameter integer FIFO_BYTES = 16384;

  `include "mw_stream.vh"

  input wire clk;
  input wire rst_n;

  // MAC frames
  input wire [511:0] s_axis_tdata;
  input wire [63:0] s_axis_tkeep;
  input wire s_axis_tlast;
  input wire s_axis_tuser;
  input wire s_axis_tvalid;
  output wire s_axis_tready;

  // Re-injected frames from mw_tro
  input wire rij_valid;
  output wire rij_ready;
  input wire [511:0] rij_data;
  input wire [63:0] rij_keep;
  input wire rij_last;

  // Packet buffer reservation and write
  output wire rsv_valid;
  input wire rsv_ready;
  output wire [CELLS_W-1:0] rsv_cells;
  output wire rsv_reinj;
  input wire [HANDLE_W-1:0] rsv_handle;
  output wire wr_valid;
  input wire wr_ready;
  output wire [511:0] wr_data;
  output wire wr_last;
  output wire [6:0] wr_bytes;

  // Free park entries in mw_flw
  input wire [8:0] park_free;

  // Records to mw_hcl
  output wire dn_valid;
  input wire dn_ready;
  output wire [REC_TYPE_W-1:0] dn_type;
  output wire [REC_SLOT_W-1:0] dn_slot;
  output wire [REC_FLOW_W-1:0] dn_flow;
  output wire [REC_TAG_W-1:0] dn_tag;
  output wire [REC_DATA_W-1:0] dn_data;

  input wire init_done;
  input wire [EPOCH_W-1:0] epoch;
  output wire stamp;
  output wire [7:0] evt;

  assign s_axis_tready = 1'b0;
  assign rij_ready = 1'b0;
  assign rsv_valid = 1'b0;
  assign rsv_cells = {CELLS_W{1'b0}};
  assign rsv_reinj = 1'b0;
  assign wr_valid = 1'b0;
  assign wr_data = 512'd0;
  assign wr_last = 1'b0;
  assign wr_bytes = 7'd0;
  assign dn_valid = 1'b0;
  assign dn_type = REC_START;
  assign dn_slot = {REC_SLOT_W{1'b0}};
  assign dn_flow = {REC_FLOW_W{1'b0}};
  assign dn_tag = {REC_TAG_W{1'b0}};
  assign dn_data = {REC_DATA_W{1'b0}};
  assign stamp = 1'b0;
  assign evt = 8'd0;

endmodule
