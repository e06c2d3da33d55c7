// Host rings: alert records and mirrored frames written into host memory
//
// An alert record waits in a two-entry queue. At its head we drop it when the
// ring is full, counting writes still in flight, or give it the next slot and
// send one AW of two 32-byte beats. Mirror copies come from mw_hif_mirror as
// bursts, with their descriptors read ahead by mw_hif_fetch. The two sources
// take turns on the write channel a whole burst at a time, and every write
// uses one ID, so B responses come back in issue order and a queue of burst
// kinds tells whose each one is.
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
    mirror_post,
    irq_count,
    irq_timer,
    irq_enable_next,
    swap_irq_next,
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
  input wire [15:0] mirror_post;
  input wire [15:0] irq_count;
  input wire [15:0] irq_timer;
  input wire [1:0] irq_enable_next;
  input wire swap_irq_next;
  input wire [1:0] irq_ack;
  output wire [15:0] alert_prod;
  output wire [15:0] mirror_prod;
  output wire [1:0] irq_status;
  output reg irq;

  output wire [6:0] evt;

  parameter integer WRITES_MAX = 256;

  localparam integer WRITES_W = $clog2(WRITES_MAX + 1);
  localparam [WRITES_W-1:0] WRITES_FULL = WRITES_MAX[WRITES_W-1:0];
  localparam [WRITES_W-1:0] WRITES_ONE = 1;
  localparam [4:0] SIZE_LOG2_MAX = 5'd15;
  localparam integer SLOT_W = 15;
  localparam integer RECORD_W = 8 * ALERT_RECORD_BYTES;
  localparam integer RECORD_LSB = 6;

  // Burst kinds
  localparam integer KIND_W = 2;
  localparam [KIND_W-1:0] KIND_ALERT = 2'd0;
  localparam [KIND_W-1:0] KIND_MIRROR_DATA = 2'd1;
  localparam [KIND_W-1:0] KIND_MIRROR_DONE = 2'd2;

  localparam [7:0] AW_LEN_TWO_BEATS = 8'd1;
  localparam [2:0] AX_SIZE_32B = 3'd5;
  localparam [1:0] AX_BURST_INCR = 2'd1;
  localparam [HOST_ID_W-1:0] HOST_ID = {HOST_ID_W{1'b0}};

  // Event bits
  localparam integer EV_ALERT = 0;
  localparam integer EV_ALERT_DROP = 1;
  localparam integer EV_MIRROR = 2;
  localparam integer EV_MIRROR_DROP = 3;
  localparam integer EV_MIRROR_DESC_ERR = 4;
  localparam integer EV_MIRROR_TRUNC = 5;
  localparam integer EV_WRITE_ERR = 6;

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

  // Mirror bursts
  wire mir_burst_valid;
  wire mir_burst_ready;
  wire [HOST_ADDR_W-1:0] mir_burst_addr;
  wire [7:0] mir_burst_len;
  wire mir_burst_completion;
  wire mir_w_valid;
  wire [HOST_DATA_W-1:0] mir_w_data;
  wire [HOST_DATA_W/8-1:0] mir_w_strb;
  wire mir_w_last;

  // Kinds of the bursts waiting for their B response
  wire hif_kind_room;
  wire hif_kind_valid;
  wire [KIND_W-1:0] hif_kind;
  wire [WRITES_W-1:0] hif_kind_count;
  reg hif_last_mirror;

  wire hif_aw_free = !hif_aw_valid || m_axi_awready;
  wire hif_w_free = !hif_w_valid || (m_axi_wready && hif_w_beat);
  wire hif_channel_free = hif_aw_free && hif_w_free && !mir_w_valid && hif_kind_room;
  wire hif_slot_room = (hif_writes_open != WRITES_FULL);
  wire hif_drop = hif_head_valid && hif_full;
  wire hif_alert_wants = hif_head_valid && !hif_full && hif_slot_room;

  // Turns alternate when both sources wait
  wire hif_alert_turn = hif_alert_wants && (!mir_burst_valid || hif_last_mirror);
  wire hif_issue = hif_channel_free && hif_alert_turn;
  assign mir_burst_ready = hif_channel_free && mir_burst_valid && !hif_alert_turn;
  wire hif_mir_issue = mir_burst_valid && mir_burst_ready;

  wire hif_b_take = m_axi_bvalid && m_axi_bready;
  wire hif_b_known = hif_b_take && hif_kind_valid;
  wire hif_b_done = hif_b_known && (hif_kind == KIND_ALERT) &&
      (hif_writes_open != {WRITES_W{1'b0}});
  wire hif_mir_b_done = hif_b_known && (hif_kind == KIND_MIRROR_DONE);
  wire hif_b_error = hif_b_known && (m_axi_bresp != 2'b00);

  mw_fifo #(
      .WIDTH(KIND_W),
      .DEPTH(WRITES_MAX),
      .CNT_W(WRITES_W)
  ) u_kinds (
      .clk(clk),
      .rst_n(rst_n),
      .wr_valid(hif_issue || hif_mir_issue),
      .wr_ready(hif_kind_room),
      .wr_data (hif_mir_issue ? (mir_burst_completion ? KIND_MIRROR_DONE : KIND_MIRROR_DATA) :
                KIND_ALERT),
      .rd_valid(hif_kind_valid),
      .rd_ready(hif_b_take),
      .rd_data(hif_kind),
      .count(hif_kind_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hif_last_mirror <= 1'b0;
    end else if (hif_issue || hif_mir_issue) begin
      hif_last_mirror <= hif_mir_issue;
    end
  end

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

  reg [7:0] hif_aw_len;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hif_aw_valid <= 1'b0;
      hif_aw_addr  <= {HOST_ADDR_W{1'b0}};
      hif_aw_len   <= 8'd0;
    end else begin
      if (hif_issue) begin
        hif_aw_valid <= 1'b1;
        hif_aw_addr  <= {hif_record_addr, {RECORD_LSB{1'b0}}};
        hif_aw_len   <= AW_LEN_TWO_BEATS;
      end else if (hif_mir_issue) begin
        hif_aw_valid <= 1'b1;
        hif_aw_addr  <= mir_burst_addr;
        hif_aw_len   <= mir_burst_len;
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
  assign m_axi_awlen = hif_aw_len;
  assign m_axi_awsize = AX_SIZE_32B;
  assign m_axi_awburst = AX_BURST_INCR;
  assign m_axi_awvalid = hif_aw_valid;
  // The two W sources never overlap, so the mirror's valid selects
  wire [HOST_DATA_W-1:0] hif_alert_wdata = hif_w_beat ? hif_w_record[RECORD_W-1:HOST_DATA_W] :
      hif_w_record[HOST_DATA_W-1:0];

  assign m_axi_wdata  = mir_w_valid ? mir_w_data : hif_alert_wdata;
  assign m_axi_wstrb  = mir_w_valid ? mir_w_strb : {HOST_DATA_W / 8{1'b1}};
  assign m_axi_wlast  = mir_w_valid ? mir_w_last : hif_w_beat;
  assign m_axi_wvalid = hif_w_valid || mir_w_valid;
  assign m_axi_bready = hif_running;

  // Descriptor reads, read ahead of the copies
  wire mir_ar_valid;
  wire [HOST_ADDR_W-1:0] mir_ar_addr;
  wire [2:0] mir_ar_len;

  assign m_axi_arid = HOST_ID;
  assign m_axi_araddr = mir_ar_addr;
  assign m_axi_arlen = {5'd0, mir_ar_len};
  assign m_axi_arsize = AX_SIZE_32B;
  assign m_axi_arburst = AX_BURST_INCR;
  assign m_axi_arvalid = mir_ar_valid;
  assign m_axi_rready = hif_running;

  // ---------------------------------------------------------------------------
  // Mirror copies

  localparam integer DESC_W = 1 + 16 + HOST_ADDR_W - 8;
  localparam integer STORE_DEPTH = 64;
  localparam integer OPEN_W = $clog2(STORE_DEPTH) + 1;

  wire mir_desc_valid;
  wire mir_desc_ready;
  wire [DESC_W-1:0] mir_desc_data;
  wire [OPEN_W-1:0] mir_fetch_open;
  wire [OPEN_W-1:0] mir_beats_open;
  wire [15:0] mir_taken;

  mw_hif_fetch #(
      .STORE_DEPTH(STORE_DEPTH)
  ) u_fetch (
      .clk             (clk),
      .rst_n           (rst_n),
      .ar_valid        (mir_ar_valid),
      .ar_ready        (m_axi_arready),
      .ar_addr         (mir_ar_addr),
      .ar_len          (mir_ar_len),
      .r_valid         (m_axi_rvalid && hif_running),
      .r_data          (m_axi_rdata),
      .r_resp          (m_axi_rresp),
      .desc_valid      (mir_desc_valid),
      .desc_ready      (mir_desc_ready),
      .desc_data       (mir_desc_data),
      .mirror_base     (mirror_base),
      .mirror_size_log2(mirror_size_log2),
      .mirror_post     (mirror_post),
      .mirror_taken    (mir_taken),
      .fetch_open      (mir_fetch_open),
      .beats_open      (mir_beats_open)
  );

  wire mir_evt_drop;
  wire mir_evt_desc_err;
  wire mir_evt_trunc;

  mw_hif_mirror u_mirror (
      .clk             (clk),
      .rst_n           (rst_n),
      .mir_valid       (mir_valid),
      .mir_ready       (mir_ready),
      .mir_handle      (mir_handle),
      .mir_len         (mir_len),
      .mir_done        (mir_done),
      .pbf_req_valid   (pbf_req_valid),
      .pbf_req_ready   (pbf_req_ready),
      .pbf_req_cell    (pbf_req_cell),
      .pbf_rsp_valid   (pbf_rsp_valid),
      .pbf_rsp_data    (pbf_rsp_data),
      .pbf_rsp_next    (pbf_rsp_next),
      .desc_valid      (mir_desc_valid),
      .desc_ready      (mir_desc_ready),
      .desc_data       (mir_desc_data),
      .burst_valid     (mir_burst_valid),
      .burst_ready     (mir_burst_ready),
      .burst_addr      (mir_burst_addr),
      .burst_len       (mir_burst_len),
      .burst_completion(mir_burst_completion),
      .w_valid         (mir_w_valid),
      .w_ready         (m_axi_wready),
      .w_data          (mir_w_data),
      .w_strb          (mir_w_strb),
      .w_last          (mir_w_last),
      .mirror_base     (mirror_base),
      .mirror_size_log2(mirror_size_log2),
      .mirror_post     (mirror_post),
      .mirror_taken    (mir_taken),
      .evt_drop        (mir_evt_drop),
      .evt_desc_err    (mir_evt_desc_err),
      .evt_trunc       (mir_evt_trunc)
  );

  reg [15:0] hif_mir_prod;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hif_mir_prod <= 16'd0;
    end else if (hif_mir_b_done) begin
      hif_mir_prod <= hif_mir_prod + 16'd1;
    end
  end

  // ---------------------------------------------------------------------------
  // Interrupt moderation, one per ring

  wire hif_irq_alert;
  wire hif_irq_mirror;
  wire hif_irq_alert_next;
  wire hif_irq_mirror_next;

  mw_hif_moderate u_alert_irq (
      .clk        (clk),
      .rst_n      (rst_n),
      .written    (hif_b_done),
      .irq_count  (irq_count),
      .irq_timer  (irq_timer),
      .ack        (irq_ack[0]),
      .status     (hif_irq_alert),
      .status_next(hif_irq_alert_next)
  );

  mw_hif_moderate u_mirror_irq (
      .clk        (clk),
      .rst_n      (rst_n),
      .written    (hif_mir_b_done),
      .irq_count  (irq_count),
      .irq_timer  (irq_timer),
      .ack        (irq_ack[1]),
      .status     (hif_irq_mirror),
      .status_next(hif_irq_mirror_next)
  );

  assign alert_prod = hif_prod;
  assign irq_status = {hif_irq_mirror, hif_irq_alert};

  // Interrupt pin
  //
  // An interrupt controller samples the pin in its own clock domain, so we drive
  // it from one flop. The flop loads the values that the status and enable bits
  // take at the same edge, so the pin still equals IRQ_STATUS & IRQ_ENABLE in
  // every cycle.
  wire hif_irq_next = |({hif_irq_mirror_next, hif_irq_alert_next} & irq_enable_next) ||
      swap_irq_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq <= 1'b0;
    end else begin
      irq <= hif_irq_next;
    end
  end

  assign mirror_prod = hif_mir_prod;

  // ---------------------------------------------------------------------------
  // Events

  reg [6:0] hif_evt;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hif_evt <= 7'd0;
    end else begin
      hif_evt[EV_ALERT] <= hif_b_done;
      hif_evt[EV_ALERT_DROP] <= hif_drop;
      hif_evt[EV_MIRROR] <= hif_mir_b_done;
      hif_evt[EV_MIRROR_DROP] <= mir_evt_drop;
      hif_evt[EV_MIRROR_DESC_ERR] <= mir_evt_desc_err;
      hif_evt[EV_MIRROR_TRUNC] <= mir_evt_trunc;
      hif_evt[EV_WRITE_ERR] <= hif_b_error;
    end
  end

  assign evt = hif_evt;

  // Every write response advances its ring whatever its BRESP, and reads
  // return in order one descriptor a beat, so neither the read ID nor RLAST
  // is needed. The bound checker reads the fetch counts.
  wire hif_unused = &{
    1'b0,
    mir_fetch_open,
    mir_beats_open,
    m_axi_bid,
    m_axi_rid,
    m_axi_rlast,
    hif_queue_count,
    hif_kind_count,
    hif_slot_mask[15:SLOT_W],
    alert_base[RECORD_LSB-1:0]
  };

endmodule
