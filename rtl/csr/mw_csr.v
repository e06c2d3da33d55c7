module mw_csr (
    clk,
    rst_n,
    s_axil_awaddr,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_bresp,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_araddr,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_rdata,
    s_axil_rresp,
    s_axil_rvalid,
    s_axil_rready,
    tbl_valid,
    tbl_id,
    tbl_bank,
    tbl_addr,
    tbl_data,
    epoch,
    stamp,
    done_valid,
    done_epoch,
    parse_action,
    fail_mode,
    hold_timeout,
    idle_timeout,
    close_timeout,
    aging_rate,
    tick,
    time_now,
    dir_base,
    ctx_base,
    set_base,
    held_base,
    stash_base,
    buckets_log2,
    flow_start,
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
    init_done,
    evt
);

  `include "mw_stream.vh"
  `include "mw_tbl.vh"
  `include "mw_csr_map.vh"
  `include "mw_mem_if.vh"

  input wire clk;
  input wire rst_n;

  // AXI4-Lite slave
  input wire [CSR_ADDR_W-1:0] s_axil_awaddr;
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [31:0] s_axil_wdata;
  input wire [3:0] s_axil_wstrb;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  output wire [1:0] s_axil_bresp;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  input wire [CSR_ADDR_W-1:0] s_axil_araddr;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  output wire [31:0] s_axil_rdata;
  output wire [1:0] s_axil_rresp;
  output wire s_axil_rvalid;
  input wire s_axil_rready;

  // Table writes to every unit
  output wire tbl_valid;
  output wire [TBL_ID_W-1:0] tbl_id;
  output wire tbl_bank;
  output wire [TBL_ADDR_W-1:0] tbl_addr;
  output wire [TBL_DATA_W-1:0] tbl_data;

  // Rule versions
  output wire [EPOCH_W-1:0] epoch;
  input wire stamp;
  input wire done_valid;
  input wire [EPOCH_W-1:0] done_epoch;

  // Configuration
  output wire parse_action;
  output wire [15:0] fail_mode;
  output wire [15:0] hold_timeout;
  output wire [15:0] idle_timeout;
  output wire [15:0] close_timeout;
  output wire [15:0] aging_rate;
  output wire [15:0] tick;
  output wire [63:0] time_now;
  output wire [DRAM_ADDR_W-1:0] dir_base;
  output wire [DRAM_ADDR_W-1:0] ctx_base;
  output wire [DRAM_ADDR_W-1:0] set_base;
  output wire [DRAM_ADDR_W-1:0] held_base;
  output wire [DRAM_ADDR_W-1:0] stash_base;
  output wire [4:0] buckets_log2;
  output wire flow_start;
  output wire [63:0] alert_base;
  output wire [4:0] alert_size_log2;
  output wire [15:0] alert_cons;
  output wire [63:0] mirror_base;
  output wire [4:0] mirror_size_log2;
  output wire [15:0] mirror_cons;
  output wire [15:0] irq_count;
  output wire [15:0] irq_timer;
  output wire [1:0] irq_enable;
  output wire [1:0] irq_ack;

  // Status
  input wire [15:0] alert_prod;
  input wire [15:0] mirror_prod;
  input wire [1:0] irq_status;
  input wire init_done;
  input wire [EVT_W-1:0] evt;

  assign s_axil_awready = 1'b0;
  assign s_axil_wready = 1'b0;
  assign s_axil_bresp = 2'd0;
  assign s_axil_bvalid = 1'b0;
  assign s_axil_arready = 1'b0;
  assign s_axil_rdata = 32'd0;
  assign s_axil_rresp = 2'd0;
  assign s_axil_rvalid = 1'b0;
  assign tbl_valid = 1'b0;
  assign tbl_id = {TBL_ID_W{1'b0}};
  assign tbl_bank = 1'b0;
  assign tbl_addr = {TBL_ADDR_W{1'b0}};
  assign tbl_data = {TBL_DATA_W{1'b0}};
  assign epoch = {EPOCH_W{1'b0}};
  assign parse_action = 1'b0;
  assign fail_mode = 16'd0;
  assign hold_timeout = 16'd0;
  assign idle_timeout = 16'd0;
  assign close_timeout = 16'd0;
  assign aging_rate = 16'd0;
  assign tick = 16'd0;
  assign time_now = 64'd0;
  assign dir_base = {DRAM_ADDR_W{1'b0}};
  assign ctx_base = {DRAM_ADDR_W{1'b0}};
  assign set_base = {DRAM_ADDR_W{1'b0}};
  assign held_base = {DRAM_ADDR_W{1'b0}};
  assign stash_base = {DRAM_ADDR_W{1'b0}};
  assign buckets_log2 = 5'd0;
  assign flow_start = 1'b0;
  assign alert_base = 64'd0;
  assign alert_size_log2 = 5'd0;
  assign alert_cons = 16'd0;
  assign mirror_base = 64'd0;
  assign mirror_size_log2 = 5'd0;
  assign mirror_cons = 16'd0;
  assign irq_count = 16'd0;
  assign irq_timer = 16'd0;
  assign irq_enable = 2'd0;
  assign irq_ack = 2'd0;

endmodule
