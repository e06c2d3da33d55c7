// Alert ring: alert records from mw_vdt written into a ring in host memory
//
// A record waits in a two-entry queue. At its head we drop it when the ring is
// full, counting writes still in flight, or give it the next slot and send one
// AW of two 32-byte beats. The record moves to the W buffer, so the next one
// is decided while its beats go out. ALERT_PROD advances with each B response,
// and these come back in order because every write uses one ID.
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

  parameter integer WRITES_MAX = 16;

  localparam integer WRITES_W = $clog2(WRITES_MAX + 1);
  localparam [WRITES_W-1:0] WRITES_FULL = WRITES_MAX[WRITES_W-1:0];
  localparam [WRITES_W-1:0] WRITES_ONE = 1;
  localparam [4:0] SIZE_LOG2_MAX = 5'd15;
  localparam integer SLOT_W = 15;
  localparam integer RECORD_W = 8 * ALERT_RECORD_BYTES;
  localparam integer RECORD_LSB = 6;
  localparam integer TIMER_W = 24;
  localparam integer TIMER_UNIT_LOG2 = 8;

  localparam [7:0] AW_LEN_TWO_BEATS = 8'd1;
  localparam [2:0] AX_SIZE_32B = 3'd5;
  localparam [1:0] AX_BURST_INCR = 2'd1;
  localparam [HOST_ID_W-1:0] HOST_ID = {HOST_ID_W{1'b0}};

  // Event bits
  localparam integer EV_ALERT = 0;
  localparam integer EV_ALERT_DROP = 1;
  localparam integer EV_MIRROR = 2;
  localparam integer EV_MIRROR_DROP = 3;

  reg hif_running;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hif_running <= 1'b0;
    end else begin
      hif_running <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Record queue

  wire hif_head_valid;
  wire hif_head_pop;
  wire [RECORD_W-1:0] hif_head;
  wire [1:0] hif_queue_count;

  mw_fifo #(
      .WIDTH(RECORD_W),
      .DEPTH(2),
      .CNT_W(2)
  ) u_queue (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(al_valid),
      .wr_ready(al_ready),
      .wr_data (al_data),
      .rd_valid(hif_head_valid),
      .rd_ready(hif_head_pop),
      .rd_data (hif_head),
      .count   (hif_queue_count)
  );

  // ---------------------------------------------------------------------------
  // Slot decision

  reg [15:0] hif_issue_index;
  reg [15:0] hif_prod;
  reg [WRITES_W-1:0] hif_writes_open;
  reg hif_aw_valid;
  reg [HOST_ADDR_W-1:0] hif_aw_addr;
  reg hif_w_valid;
  reg hif_w_beat;
  reg [RECORD_W-1:0] hif_w_record;

  // Sizes past 2^15 cannot be told from an empty ring with 16-bit indices
  wire [4:0] hif_size_log2 = (alert_size_log2 > SIZE_LOG2_MAX) ? SIZE_LOG2_MAX : alert_size_log2;
  wire [16:0] hif_size = 17'd1 << hif_size_log2;
  wire [15:0] hif_slot_mask = hif_size[15:0] - 16'd1;
  wire [SLOT_W-1:0] hif_slot = hif_issue_index[SLOT_W-1:0] & hif_slot_mask[SLOT_W-1:0];

  // Writes in flight hold their slots, so the fill level counts them
  wire [15:0] hif_used = hif_issue_index - alert_cons;
  wire hif_full = ({1'b0, hif_used} >= hif_size);

  wire hif_aw_free = !hif_aw_valid || m_axi_awready;
  wire hif_w_free = !hif_w_valid || (m_axi_wready && hif_w_beat);
  wire hif_slot_room = (hif_writes_open != WRITES_FULL);
  wire hif_drop = hif_head_valid && hif_full;
  wire hif_issue = hif_head_valid && !hif_full && hif_aw_free && hif_w_free && hif_slot_room;
  wire hif_b_take = m_axi_bvalid && m_axi_bready;
  wire hif_b_done = hif_b_take && (hif_writes_open != {WRITES_W{1'b0}});

  assign hif_head_pop = hif_drop || hif_issue;

  // The base is taken as 64-byte aligned, its low bits are ignored
  wire [HOST_ADDR_W-RECORD_LSB-1:0] hif_record_addr =
      alert_base[HOST_ADDR_W-1:RECORD_LSB] + {{(HOST_ADDR_W - RECORD_LSB - SLOT_W) {1'b0}}, hif_slot};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hif_issue_index <= 16'd0;
      hif_prod <= 16'd0;
      hif_writes_open <= {WRITES_W{1'b0}};
    end else begin
      if (hif_issue) begin
        hif_issue_index <= hif_issue_index + 16'd1;
      end
      if (hif_b_done) begin
        hif_prod <= hif_prod + 16'd1;
      end
      if (hif_issue && !hif_b_done) begin
        hif_writes_open <= hif_writes_open + WRITES_ONE;
      end else if (hif_b_done && !hif_issue) begin
        hif_writes_open <= hif_writes_open - WRITES_ONE;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // AW and W channels

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hif_aw_valid <= 1'b0;
      hif_aw_addr  <= {HOST_ADDR_W{1'b0}};
    end else begin
      if (hif_issue) begin
        hif_aw_valid <= 1'b1;
        hif_aw_addr  <= {hif_record_addr, {RECORD_LSB{1'b0}}};
      end else if (m_axi_awready) begin
        hif_aw_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hif_w_valid <= 1'b0;
      hif_w_beat  <= 1'b0;
    end else begin
      if (hif_issue) begin
        hif_w_valid <= 1'b1;
        hif_w_beat  <= 1'b0;
      end else if (hif_w_valid && m_axi_wready) begin
        hif_w_valid <= !hif_w_beat;
        hif_w_beat  <= 1'b1;
      end
    end
  end

  // Record data, qualified by hif_w_valid
  always @(posedge clk) begin
    if (hif_issue) begin
      hif_w_record <= hif_head;
    end
  end

  assign m_axi_awid = HOST_ID;
  assign m_axi_awaddr = hif_aw_addr;
  assign m_axi_awlen = AW_LEN_TWO_BEATS;
  assign m_axi_awsize = AX_SIZE_32B;
  assign m_axi_awburst = AX_BURST_INCR;
  assign m_axi_awvalid = hif_aw_valid;
  assign m_axi_wdata = hif_w_beat ? hif_w_record[RECORD_W-1:HOST_DATA_W] :
      hif_w_record[HOST_DATA_W-1:0];
  assign m_axi_wstrb = {HOST_DATA_W / 8{1'b1}};
  assign m_axi_wlast = hif_w_beat;
  assign m_axi_wvalid = hif_w_valid;
  assign m_axi_bready = hif_running;

  // Reads are not used
  assign m_axi_arid = HOST_ID;
  assign m_axi_araddr = {HOST_ADDR_W{1'b0}};
  assign m_axi_arlen = 8'd0;
  assign m_axi_arsize = AX_SIZE_32B;
  assign m_axi_arburst = AX_BURST_INCR;
  assign m_axi_arvalid = 1'b0;
  assign m_axi_rready = hif_running;

  // ---------------------------------------------------------------------------
  // Interrupt moderation

  reg [15:0] hif_irq_pending;
  reg [TIMER_W-1:0] hif_irq_elapsed;
  reg hif_irq_alert;

  wire hif_irq_ack = irq_ack[0];
  wire hif_irq_waiting = (hif_irq_pending != 16'd0);
  wire hif_irq_count_hit = hif_irq_waiting && (hif_irq_pending >= irq_count);
  wire hif_irq_timer_hit = hif_irq_waiting && (irq_timer != 16'd0) &&
      (hif_irq_elapsed[TIMER_W-1:TIMER_UNIT_LOG2] >= irq_timer);

  // A record written in the cycle of the clear counts toward the next interrupt
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hif_irq_pending <= 16'd0;
      hif_irq_elapsed <= {TIMER_W{1'b0}};
      hif_irq_alert   <= 1'b0;
    end else begin
      if (hif_irq_ack) begin
        hif_irq_pending <= {15'd0, hif_b_done};
      end else if (hif_b_done && hif_irq_pending != 16'hFFFF) begin
        hif_irq_pending <= hif_irq_pending + 16'd1;
      end

      if (hif_irq_ack || !hif_irq_waiting) begin
        hif_irq_elapsed <= {TIMER_W{1'b0}};
      end else if (hif_irq_elapsed != {TIMER_W{1'b1}}) begin
        hif_irq_elapsed <= hif_irq_elapsed + 1'b1;
      end

      if (hif_irq_ack) begin
        hif_irq_alert <= 1'b0;
      end else if (hif_irq_count_hit || hif_irq_timer_hit) begin
        hif_irq_alert <= 1'b1;
      end
    end
  end

  assign alert_prod = hif_prod;
  assign irq_status = {1'b0, hif_irq_alert};
  assign irq = |(irq_status & irq_enable);

  // ---------------------------------------------------------------------------
  // Mirror ring, not built: no request is taken and no cell is read

  assign mir_ready = 1'b0;
  assign mir_done = 1'b0;
  assign pbf_req_valid = 1'b0;
  assign pbf_req_cell = {HANDLE_W{1'b0}};
  assign mirror_prod = 16'd0;

  // ---------------------------------------------------------------------------
  // Events

  reg [3:0] hif_evt;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hif_evt <= 4'd0;
    end else begin
      hif_evt[EV_ALERT] <= hif_b_done;
      hif_evt[EV_ALERT_DROP] <= hif_drop;
      hif_evt[EV_MIRROR] <= 1'b0;
      hif_evt[EV_MIRROR_DROP] <= 1'b0;
    end
  end

  assign evt = hif_evt;

  // Mirroring and reads are not built, and every write response advances the
  // ring whatever its BRESP, so these inputs are not used.
  wire hif_unused = &{
    1'b0,
    mir_valid,
    mir_handle,
    mir_len,
    pbf_req_ready,
    pbf_rsp_valid,
    pbf_rsp_data,
    pbf_rsp_next,
    m_axi_bid,
    m_axi_bresp,
    m_axi_arready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_rvalid,
    mirror_base,
    mirror_size_log2,
    mirror_cons,
    irq_ack[1],
    hif_queue_count,
    hif_slot_mask[15:SLOT_W],
    alert_base[RECORD_LSB-1:0]
  };

endmodule
