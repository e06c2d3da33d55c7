module mw_tro (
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
    rij_valid,
    rij_ready,
    rij_data,
    rij_keep,
    rij_last,
    drain_valid,
    drain_start,
    drain_flow,
    flush_valid,
    flush_ready,
    flush_flow,
    flush_kind,
    held_base,
    fail_mode,
    hold_timeout,
    tick,
    init_done,
    evt
);
  parameter integer SLOTS = 8192;

  `include "mw_stream.vh"
  `include "mw_ctx.vh"
  `include "mw_mem_if.vh"

  input wire clk;
  input wire rst_n;

  // Records from mw_flw
  input wire up_valid;
  output wire up_ready;
  input wire [REC_TYPE_W-1:0] up_type;
  input wire [REC_SLOT_W-1:0] up_slot;
  input wire [REC_FLOW_W-1:0] up_flow;
  input wire [REC_TAG_W-1:0] up_tag;
  input wire [REC_DATA_W-1:0] up_data;

  // Records to mw_anc
  output wire dn_valid;
  input wire dn_ready;
  output wire [REC_TYPE_W-1:0] dn_type;
  output wire [REC_SLOT_W-1:0] dn_slot;
  output wire [REC_FLOW_W-1:0] dn_flow;
  output wire [REC_TAG_W-1:0] dn_tag;
  output wire [REC_DATA_W-1:0] dn_data;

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

  // Hold-move reads of the packet buffer
  output wire pbf_req_valid;
  input wire pbf_req_ready;
  output wire [HANDLE_W-1:0] pbf_req_cell;
  input wire pbf_rsp_valid;
  input wire [PBF_CELL_W-1:0] pbf_rsp_data;
  input wire [HANDLE_W-1:0] pbf_rsp_next;

  // Frees of moved frames
  output wire free_valid;
  input wire free_ready;
  output wire [HANDLE_W-1:0] free_head;
  output wire [CELLS_W-1:0] free_cells;

  // Re-injected frames to mw_prs
  output wire rij_valid;
  input wire rij_ready;
  output wire [511:0] rij_data;
  output wire [63:0] rij_keep;
  output wire rij_last;

  // Draining flows and flushes to mw_flw
  output wire drain_valid;
  output wire drain_start;
  output wire [REC_FLOW_W-1:0] drain_flow;
  output wire flush_valid;
  input wire flush_ready;
  output wire [REC_FLOW_W-1:0] flush_flow;
  output wire [FL_KIND_W-1:0] flush_kind;

  // Configuration
  input wire [DRAM_ADDR_W-1:0] held_base;
  input wire [15:0] fail_mode;
  input wire [15:0] hold_timeout;
  input wire [15:0] tick;

  output wire init_done;
  output wire [7:0] evt;

  assign up_ready = dn_ready;
  assign dn_valid = up_valid;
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
  assign pbf_req_valid = 1'b0;
  assign pbf_req_cell = {HANDLE_W{1'b0}};
  assign free_valid = 1'b0;
  assign free_head = {HANDLE_W{1'b0}};
  assign free_cells = {CELLS_W{1'b0}};
  assign rij_valid = 1'b0;
  assign rij_data = 512'd0;
  assign rij_keep = 64'd0;
  assign rij_last = 1'b0;
  assign drain_valid = 1'b0;
  assign drain_start = 1'b0;
  assign drain_flow = {REC_FLOW_W{1'b0}};
  assign flush_valid = 1'b0;
  assign flush_flow = {REC_FLOW_W{1'b0}};
  assign flush_kind = {FL_KIND_W{1'b0}};
  assign init_done = 1'b1;
  assign evt = 8'd0;

endmodule
