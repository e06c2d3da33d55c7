module mw_mem (
    clk,
    rst_n,
    flw_rd_valid,
    flw_rd_ready,
    flw_rd_addr,
    flw_rd_len,
    flw_rd_tag,
    flw_rdat_valid,
    flw_rdat_data,
    flw_rdat_tag,
    flw_rdat_last,
    flw_rdat_err,
    flw_rdat_free,
    flw_wr_valid,
    flw_wr_ready,
    flw_wr_addr,
    flw_wr_len,
    flw_wr_tag,
    flw_wdat_valid,
    flw_wdat_ready,
    flw_wdat_data,
    flw_wdat_last,
    flw_b_valid,
    flw_b_tag,
    flw_b_err,
    tro_rd_valid,
    tro_rd_ready,
    tro_rd_addr,
    tro_rd_len,
    tro_rd_tag,
    tro_rdat_valid,
    tro_rdat_data,
    tro_rdat_tag,
    tro_rdat_last,
    tro_rdat_err,
    tro_rdat_free,
    tro_wr_valid,
    tro_wr_ready,
    tro_wr_addr,
    tro_wr_len,
    tro_wr_tag,
    tro_wdat_valid,
    tro_wdat_ready,
    tro_wdat_data,
    tro_wdat_last,
    tro_b_valid,
    tro_b_tag,
    tro_b_err,
    rul_rd_valid,
    rul_rd_ready,
    rul_rd_addr,
    rul_rd_len,
    rul_rd_tag,
    rul_rdat_valid,
    rul_rdat_data,
    rul_rdat_tag,
    rul_rdat_last,
    rul_rdat_err,
    rul_rdat_free,
    rul_wr_valid,
    rul_wr_ready,
    rul_wr_addr,
    rul_wr_len,
    rul_wr_tag,
    rul_wdat_valid,
    rul_wdat_ready,
    rul_wdat_data,
    rul_wdat_last,
    rul_b_valid,
    rul_b_tag,
    rul_b_err,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_bid,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_rvalid,
    m_axi_rready,
    evt
);
  parameter integer WRITES_MAX = 64;
  parameter integer FLW_RBUF_BEATS = 64;
  parameter integer TRO_RBUF_BEATS = 288;
  parameter integer RUL_RBUF_BEATS = 32;

  `include "mw_mem_if.vh"

  input wire clk;
  input wire rst_n;

  // Client flw
  input wire flw_rd_valid;
  output wire flw_rd_ready;
  input wire [DRAM_ADDR_W-1:0] flw_rd_addr;
  input wire [MEM_LEN_W-1:0] flw_rd_len;
  input wire [MEM_TAG_W-1:0] flw_rd_tag;
  output wire flw_rdat_valid;
  output wire [DRAM_DATA_W-1:0] flw_rdat_data;
  output wire [MEM_TAG_W-1:0] flw_rdat_tag;
  output wire flw_rdat_last;
  output wire flw_rdat_err;
  input wire flw_rdat_free;
  input wire flw_wr_valid;
  output wire flw_wr_ready;
  input wire [DRAM_ADDR_W-1:0] flw_wr_addr;
  input wire [MEM_LEN_W-1:0] flw_wr_len;
  input wire [MEM_TAG_W-1:0] flw_wr_tag;
  input wire flw_wdat_valid;
  output wire flw_wdat_ready;
  input wire [DRAM_DATA_W-1:0] flw_wdat_data;
  input wire flw_wdat_last;
  output wire flw_b_valid;
  output wire [MEM_TAG_W-1:0] flw_b_tag;
  output wire flw_b_err;

  // Client tro
  input wire tro_rd_valid;
  output wire tro_rd_ready;
  input wire [DRAM_ADDR_W-1:0] tro_rd_addr;
  input wire [MEM_LEN_W-1:0] tro_rd_len;
  input wire [MEM_TAG_W-1:0] tro_rd_tag;
  output wire tro_rdat_valid;
  output wire [DRAM_DATA_W-1:0] tro_rdat_data;
  output wire [MEM_TAG_W-1:0] tro_rdat_tag;
  output wire tro_rdat_last;
  output wire tro_rdat_err;
  input wire tro_rdat_free;
  input wire tro_wr_valid;
  output wire tro_wr_ready;
  input wire [DRAM_ADDR_W-1:0] tro_wr_addr;
  input wire [MEM_LEN_W-1:0] tro_wr_len;
  input wire [MEM_TAG_W-1:0] tro_wr_tag;
  input wire tro_wdat_valid;
  output wire tro_wdat_ready;
  input wire [DRAM_DATA_W-1:0] tro_wdat_data;
  input wire tro_wdat_last;
  output wire tro_b_valid;
  output wire [MEM_TAG_W-1:0] tro_b_tag;
  output wire tro_b_err;

  // Client rul
  input wire rul_rd_valid;
  output wire rul_rd_ready;
  input wire [DRAM_ADDR_W-1:0] rul_rd_addr;
  input wire [MEM_LEN_W-1:0] rul_rd_len;
  input wire [MEM_TAG_W-1:0] rul_rd_tag;
  output wire rul_rdat_valid;
  output wire [DRAM_DATA_W-1:0] rul_rdat_data;
  output wire [MEM_TAG_W-1:0] rul_rdat_tag;
  output wire rul_rdat_last;
  output wire rul_rdat_err;
  input wire rul_rdat_free;
  input wire rul_wr_valid;
  output wire rul_wr_ready;
  input wire [DRAM_ADDR_W-1:0] rul_wr_addr;
  input wire [MEM_LEN_W-1:0] rul_wr_len;
  input wire [MEM_TAG_W-1:0] rul_wr_tag;
  input wire rul_wdat_valid;
  output wire rul_wdat_ready;
  input wire [DRAM_DATA_W-1:0] rul_wdat_data;
  input wire rul_wdat_last;
  output wire rul_b_valid;
  output wire [MEM_TAG_W-1:0] rul_b_tag;
  output wire rul_b_err;

  // AXI4 master
  output wire [DRAM_ID_W-1:0] m_axi_awid;
  output wire [DRAM_ADDR_W-1:0] m_axi_awaddr;
  output wire [7:0] m_axi_awlen;
  output wire [2:0] m_axi_awsize;
  output wire [1:0] m_axi_awburst;
  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [DRAM_DATA_W-1:0] m_axi_wdata;
  output wire [DRAM_DATA_W/8-1:0] m_axi_wstrb;
  output wire m_axi_wlast;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  input wire [DRAM_ID_W-1:0] m_axi_bid;
  input wire [1:0] m_axi_bresp;
  input wire m_axi_bvalid;
  output wire m_axi_bready;
  output wire [DRAM_ID_W-1:0] m_axi_arid;
  output wire [DRAM_ADDR_W-1:0] m_axi_araddr;
  output wire [7:0] m_axi_arlen;
  output wire [2:0] m_axi_arsize;
  output wire [1:0] m_axi_arburst;
  output wire m_axi_arvalid;
  input wire m_axi_arready;
  input wire [DRAM_ID_W-1:0] m_axi_rid;
  input wire [DRAM_DATA_W-1:0] m_axi_rdata;
  input wire [1:0] m_axi_rresp;
  input wire m_axi_rlast;
  input wire m_axi_rvalid;
  output wire m_axi_rready;

  output wire [3:0] evt;

  assign flw_rd_ready = 1'b0;
  assign flw_rdat_valid = 1'b0;
  assign flw_rdat_data = {DRAM_DATA_W{1'b0}};
  assign flw_rdat_tag = {MEM_TAG_W{1'b0}};
  assign flw_rdat_last = 1'b0;
  assign flw_rdat_err = 1'b0;
  assign flw_wr_ready = 1'b0;
  assign flw_wdat_ready = 1'b0;
  assign flw_b_valid = 1'b0;
  assign flw_b_tag = {MEM_TAG_W{1'b0}};
  assign flw_b_err = 1'b0;
  assign tro_rd_ready = 1'b0;
  assign tro_rdat_valid = 1'b0;
  assign tro_rdat_data = {DRAM_DATA_W{1'b0}};
  assign tro_rdat_tag = {MEM_TAG_W{1'b0}};
  assign tro_rdat_last = 1'b0;
  assign tro_rdat_err = 1'b0;
  assign tro_wr_ready = 1'b0;
  assign tro_wdat_ready = 1'b0;
  assign tro_b_valid = 1'b0;
  assign tro_b_tag = {MEM_TAG_W{1'b0}};
  assign tro_b_err = 1'b0;
  assign rul_rd_ready = 1'b0;
  assign rul_rdat_valid = 1'b0;
  assign rul_rdat_data = {DRAM_DATA_W{1'b0}};
  assign rul_rdat_tag = {MEM_TAG_W{1'b0}};
  assign rul_rdat_last = 1'b0;
  assign rul_rdat_err = 1'b0;
  assign rul_wr_ready = 1'b0;
  assign rul_wdat_ready = 1'b0;
  assign rul_b_valid = 1'b0;
  assign rul_b_tag = {MEM_TAG_W{1'b0}};
  assign rul_b_err = 1'b0;
  assign m_axi_awid = {DRAM_ID_W{1'b0}};
  assign m_axi_awaddr = {DRAM_ADDR_W{1'b0}};
  assign m_axi_awlen = 8'd0;
  assign m_axi_awsize = 3'd6;
  assign m_axi_awburst = 2'd1;
  assign m_axi_awvalid = 1'b0;
  assign m_axi_wdata = {DRAM_DATA_W{1'b0}};
  assign m_axi_wstrb = {DRAM_DATA_W / 8{1'b1}};
  assign m_axi_wlast = 1'b0;
  assign m_axi_wvalid = 1'b0;
  assign m_axi_bready = 1'b1;
  assign m_axi_arid = {DRAM_ID_W{1'b0}};
  assign m_axi_araddr = {DRAM_ADDR_W{1'b0}};
  assign m_axi_arlen = 8'd0;
  assign m_axi_arsize = 3'd6;
  assign m_axi_arburst = 2'd1;
  assign m_axi_arvalid = 1'b0;
  assign m_axi_rready = 1'b1;
  assign evt = 4'd0;

endmodule
