module mw_flw (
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
    ev_valid,
    ev_ready,
    ev_slot,
    ev_flow,
    ev_ctx,
    ev_static_dirty,
    stg_valid,
    stg_handler,
    stg_line,
    stg_data,
    drain_valid,
    drain_start,
    drain_flow,
    flush_valid,
    flush_ready,
    flush_flow,
    flush_kind,
    park_free,
    dir_base,
    ctx_base,
    set_base,
    stash_base,
    buckets_log2,
    flow_start,
    tick,
    idle_timeout,
    close_timeout,
    aging_rate,
    init_done,
    evt
);
  parameter integer SLOTS = 8192;
  parameter integer HANDLERS = 64;
  parameter integer PARK_ENTRIES = 256;

  `include "mw_stream.vh"
  `include "mw_ctx.vh"
  `include "mw_mem_if.vh"

  input wire clk;
  input wire rst_n;

  // Records from mw_hcl
  input wire up_valid;
  output wire up_ready;
  input wire [REC_TYPE_W-1:0] up_type;
  input wire [REC_SLOT_W-1:0] up_slot;
  input wire [REC_FLOW_W-1:0] up_flow;
  input wire [REC_TAG_W-1:0] up_tag;
  input wire [REC_DATA_W-1:0] up_data;

  // Records to mw_tro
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

  // Evicted contexts from mw_vdt
  input wire ev_valid;
  output wire ev_ready;
  input wire [REC_SLOT_W-1:0] ev_slot;
  input wire [REC_FLOW_W-1:0] ev_flow;
  input wire [CTX_W-1:0] ev_ctx;
  input wire ev_static_dirty;

  // Matched-set lines to the mw_rul staging buffer
  output wire stg_valid;
  output wire [5:0] stg_handler;
  output wire [1:0] stg_line;
  output wire [DRAM_DATA_W-1:0] stg_data;

  // Draining flows and flushes from mw_tro
  input wire drain_valid;
  input wire drain_start;
  input wire [REC_FLOW_W-1:0] drain_flow;
  input wire flush_valid;
  output wire flush_ready;
  input wire [REC_FLOW_W-1:0] flush_flow;
  input wire [FL_KIND_W-1:0] flush_kind;

  output wire [8:0] park_free;

  // Configuration
  input wire [DRAM_ADDR_W-1:0] dir_base;
  input wire [DRAM_ADDR_W-1:0] ctx_base;
  input wire [DRAM_ADDR_W-1:0] set_base;
  input wire [DRAM_ADDR_W-1:0] stash_base;
  input wire [4:0] buckets_log2;
  input wire flow_start;
  input wire [15:0] tick;
  input wire [15:0] idle_timeout;
  input wire [15:0] close_timeout;
  input wire [15:0] aging_rate;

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
  assign ev_ready = 1'b1;
  assign stg_valid = 1'b0;
  assign stg_handler = 6'd0;
  assign stg_line = 2'd0;
  assign stg_data = {DRAM_DATA_W{1'b0}};
  assign flush_ready = 1'b1;
  assign park_free = 9'd256;
  assign init_done = 1'b1;
  assign evt = 8'd0;

endmodule
