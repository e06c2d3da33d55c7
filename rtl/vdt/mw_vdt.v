module mw_vdt (
    clk,
    rst_n,
    up_valid,
    up_ready,
    up_type,
    up_slot,
    up_flow,
    up_tag,
    up_data,
    pbf_req_valid,
    pbf_req_ready,
    pbf_req_cell,
    pbf_rsp_valid,
    pbf_rsp_data,
    pbf_rsp_next,
    free_valid,
    free_ready,
    free_head,
    free_cells,
    m_axis_tdata,
    m_axis_tkeep,
    m_axis_tlast,
    m_axis_tuser,
    m_axis_tvalid,
    m_axis_tready,
    ev_valid,
    ev_ready,
    ev_slot,
    ev_flow,
    ev_ctx,
    ev_static_dirty,
    al_valid,
    al_ready,
    al_data,
    mir_valid,
    mir_ready,
    mir_handle,
    mir_len,
    mir_done,
    parse_action,
    time_now,
    done_valid,
    done_epoch,
    init_done,
    evt
);
  parameter integer SLOTS = 8192;

  `include "mw_stream.vh"
  `include "mw_ctx.vh"
  `include "mw_mem_if.vh"

  input wire clk;
  input wire rst_n;

  // Records from mw_rul
  input wire up_valid;
  output wire up_ready;
  input wire [REC_TYPE_W-1:0] up_type;
  input wire [REC_SLOT_W-1:0] up_slot;
  input wire [REC_FLOW_W-1:0] up_flow;
  input wire [REC_TAG_W-1:0] up_tag;
  input wire [REC_DATA_W-1:0] up_data;

  // Egress reads and frees
  output wire pbf_req_valid;
  input wire pbf_req_ready;
  output wire [HANDLE_W-1:0] pbf_req_cell;
  input wire pbf_rsp_valid;
  input wire [PBF_CELL_W-1:0] pbf_rsp_data;
  input wire [HANDLE_W-1:0] pbf_rsp_next;
  output wire free_valid;
  input wire free_ready;
  output wire [HANDLE_W-1:0] free_head;
  output wire [CELLS_W-1:0] free_cells;

  // Switch side
  output wire [511:0] m_axis_tdata;
  output wire [63:0] m_axis_tkeep;
  output wire m_axis_tlast;
  output wire m_axis_tuser;
  output wire m_axis_tvalid;
  input wire m_axis_tready;

  // Evicted contexts to mw_flw
  output wire ev_valid;
  input wire ev_ready;
  output wire [REC_SLOT_W-1:0] ev_slot;
  output wire [REC_FLOW_W-1:0] ev_flow;
  output wire [CTX_W-1:0] ev_ctx;
  output wire ev_static_dirty;

  // Alerts and mirror requests to mw_hif
  output wire al_valid;
  input wire al_ready;
  output wire [511:0] al_data;
  output wire mir_valid;
  input wire mir_ready;
  output wire [HANDLE_W-1:0] mir_handle;
  output wire [LEN_W-1:0] mir_len;
  input wire mir_done;

  input wire parse_action;
  input wire [63:0] time_now;
  output wire done_valid;
  output wire [EPOCH_W-1:0] done_epoch;
  output wire init_done;
  output wire [8:0] evt;

  assign up_ready = 1'b1;
  assign pbf_req_valid = 1'b0;
  assign pbf_req_cell = {HANDLE_W{1'b0}};
  assign free_valid = 1'b0;
  assign free_head = {HANDLE_W{1'b0}};
  assign free_cells = {CELLS_W{1'b0}};
  assign m_axis_tdata = 512'd0;
  assign m_axis_tkeep = 64'd0;
  assign m_axis_tlast = 1'b0;
  assign m_axis_tuser = 1'b0;
  assign m_axis_tvalid = 1'b0;
  assign ev_valid = 1'b0;
  assign ev_slot = {REC_SLOT_W{1'b0}};
  assign ev_flow = {REC_FLOW_W{1'b0}};
  assign ev_ctx = {CTX_W{1'b0}};
  assign ev_static_dirty = 1'b0;
  assign al_valid = 1'b0;
  assign al_data = 512'd0;
  assign mir_valid = 1'b0;
  assign mir_handle = {HANDLE_W{1'b0}};
  assign mir_len = {LEN_W{1'b0}};
  assign done_valid = 1'b0;
  assign done_epoch = {EPOCH_W{1'b0}};
  assign init_done = 1'b1;
  assign evt = 9'd0;

endmodule
