module mw_hif (
    clk,
    rst_n,
    al_valid,
    al_ready,
    al_data,
    mir_valid,
    mir_ready,
    mir_handle,
    mir_len,
    mir_done,
    pbf_req_valid,
    pbf_req_ready,
    pbf_req_cell,
    pbf_rsp_valid,
    pbf_rsp_data,
    pbf_rsp_next,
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
    alert_base,
    alert_size_log2,
    alert_cons,
    mirror_base,
    mirror_size_log2,
    mirror_cons,
    irq_count,
    irq_timer,
    irq_enable,
    irq_ack,
    alert_prod,
    mirror_prod,
    irq_status,
    irq,
    evt
);

  `include "mw_stream.vh"
  `include "mw_mem_if.vh"

  input wire clk;
  input wire rst_n;

  // Alert records and mirror requests from mw_vdt
  input wire al_valid;
  output wire al_ready;
  input wire [511:0] al_data;
  input wire mir_valid;
  output wire mir_ready;
  input wire [HANDLE_W-1:0] mir_handle;
  input wire [LEN_W-1:0] mir_len;
  output wire mir_done;

  // Mirror reads of the packet buffer
  output wire pbf_req_valid;
  input wire pbf_req_ready;
  output wire [HANDLE_W-1:0] pbf_req_cell;
  input wire pbf_rsp_valid;
  input wire [PBF_CELL_W-1:0] pbf_rsp_data;
  input wire [HANDLE_W-1:0] pbf_rsp_next;

  // Host AXI4 master
  output wire [HOST_ID_W-1:0] m_axi_awid;
  output wire [HOST_ADDR_W-1:0] m_axi_awaddr;
  output wire [7:0] m_axi_awlen;
  output wire [2:0] m_axi_awsize;
  output wire [1:0] m_axi_awburst;
  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [HOST_DATA_W-1:0] m_axi_wdata;
  output wire [HOST_DATA_W/8-1:0] m_axi_wstrb;
  output wire m_axi_wlast;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  input wire [HOST_ID_W-1:0] m_axi_bid;
  input wire [1:0] m_axi_bresp;
  input wire m_axi_bvalid;
  output wire m_axi_bready;
  output wire [HOST_ID_W-1:0] m_axi_arid;
  output wire [HOST_ADDR_W-1:0] m_axi_araddr;
  output wire [7:0] m_axi_arlen;
  output wire [2:0] m_axi_arsize;
  output wire [1:0] m_axi_arburst;
  output wire m_axi_arvalid;
  input wire m_axi_arready;
  input wire [HOST_ID_W-1:0] m_axi_rid;
  input wire [HOST_DATA_W-1:0] m_axi_rdata;
  input wire [1:0] m_axi_rresp;
  input wire m_axi_rlast;
  input wire m_axi_rvalid;
  output wire m_axi_rready;

  // Ring configuration and status
  input wire [63:0] alert_base;
  input wire [4:0] alert_size_log2;
  input wire [15:0] alert_cons;
  input wire [63:0] mirror_base;
  input wire [4:0] mirror_size_log2;
  input wire [15:0] mirror_cons;
  input wire [15:0] irq_count;
  input wire [15:0] irq_timer;
  input wire [1:0] irq_enable;
  input wire [1:0] irq_ack;
  output wire [15:0] alert_prod;
  output wire [15:0] mirror_prod;
  output wire [1:0] irq_status;
  output wire irq;

  output wire [3:0] evt;

  assign al_ready = 1'b1;
  assign mir_ready = 1'b1;
  assign mir_done = 1'b0;
  assign pbf_req_valid = 1'b0;
  assign pbf_req_cell = {HANDLE_W{1'b0}};
  assign m_axi_awid = {HOST_ID_W{1'b0}};
  assign m_axi_awaddr = {HOST_ADDR_W{1'b0}};
  assign m_axi_awlen = 8'd0;
  assign m_axi_awsize = 3'd5;
  assign m_axi_awburst = 2'd1;
  assign m_axi_awvalid = 1'b0;
  assign m_axi_wdata = {HOST_DATA_W{1'b0}};
  assign m_axi_wstrb = {HOST_DATA_W / 8{1'b1}};
  assign m_axi_wlast = 1'b0;
  assign m_axi_wvalid = 1'b0;
  assign m_axi_bready = 1'b1;
  assign m_axi_arid = {HOST_ID_W{1'b0}};
  assign m_axi_araddr = {HOST_ADDR_W{1'b0}};
  assign m_axi_arlen = 8'd0;
  assign m_axi_arsize = 3'd5;
  assign m_axi_arburst = 2'd1;
  assign m_axi_arvalid = 1'b0;
  assign m_axi_rready = 1'b1;
  assign alert_prod = 16'd0;
  assign mirror_prod = 16'd0;
  assign irq_status = 2'd0;
  assign irq = 1'b0;
  assign evt = 4'd0;

endmodule
