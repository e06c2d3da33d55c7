// The three clients share one AXI4 port, with AXI IDs of {client, tag}. Each
// client has a read queue with a receive-buffer credit. Reads leave their
// queue in order once the credit covers the whole burst and no accepted write
// without a B response overlaps their lines. Writes take an entry of the
// outstanding-write table when accepted, and W beats follow that order.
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
  // mw_flw takes every beat as it arrives, so its credit only has to cover the four beats that
  // each of its 64 handlers can have outstanding. A smaller one caps the misses in flight.
  parameter integer FLW_RBUF_BEATS = 256;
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

  localparam integer CLIENTS = 3;
  localparam integer LINE_SHIFT = 6;
  localparam integer LINE_W = DRAM_ADDR_W - LINE_SHIFT;
  localparam integer WRITE_INDEX_W = (WRITES_MAX > 1) ? $clog2(WRITES_MAX) : 1;
  localparam integer WRITE_COUNT_W = WRITE_INDEX_W + 1;
  localparam integer AREQ_W = DRAM_ID_W + MEM_LEN_W + DRAM_ADDR_W;
  localparam integer WREQ_W = LINE_W + MEM_TAG_W + MEM_LEN_W + DRAM_ADDR_W;
  localparam integer WORDER_W = MEM_CLIENT_W + MEM_LEN_W;
  localparam integer WBEAT_W = DRAM_DATA_W + 1;
  localparam integer IDS = 1 << DRAM_ID_W;
  localparam [2:0] AXI_SIZE_64 = 3'd6;
  localparam [1:0] AXI_BURST_INCR = 2'd1;
  localparam [MEM_LEN_W-1:0] BEAT_ONE = 1;
  localparam integer EVT_READ = 0;
  localparam integer EVT_WRITE = 1;
  localparam integer EVT_READ_ERR = 2;
  localparam integer EVT_WRITE_ERR = 3;

  genvar g;
  integer c;
  integer d;
  integer e;

  reg mem_running;

  // Ports stay closed in reset and open one cycle after it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_running <= 1'b0;
    end else begin
      mem_running <= 1'b1;
    end
  end

  // Client ports as vectors, client index = AXI ID client field
  wire [CLIENTS-1:0] mem_rd_valid = {rul_rd_valid, tro_rd_valid, flw_rd_valid};
  wire [CLIENTS*DRAM_ADDR_W-1:0] mem_rd_addr = {rul_rd_addr, tro_rd_addr, flw_rd_addr};
  wire [CLIENTS*MEM_LEN_W-1:0] mem_rd_len = {rul_rd_len, tro_rd_len, flw_rd_len};
  wire [CLIENTS*MEM_TAG_W-1:0] mem_rd_tag = {rul_rd_tag, tro_rd_tag, flw_rd_tag};
  wire [CLIENTS-1:0] mem_rdat_free = {rul_rdat_free, tro_rdat_free, flw_rdat_free};
  wire [CLIENTS-1:0] mem_wr_valid = {rul_wr_valid, tro_wr_valid, flw_wr_valid};
  wire [CLIENTS*DRAM_ADDR_W-1:0] mem_wr_addr = {rul_wr_addr, tro_wr_addr, flw_wr_addr};
  wire [CLIENTS*MEM_LEN_W-1:0] mem_wr_len = {rul_wr_len, tro_wr_len, flw_wr_len};
  wire [CLIENTS*MEM_TAG_W-1:0] mem_wr_tag = {rul_wr_tag, tro_wr_tag, flw_wr_tag};
  wire [CLIENTS-1:0] mem_wdat_valid = {rul_wdat_valid, tro_wdat_valid, flw_wdat_valid};
  wire [CLIENTS*DRAM_DATA_W-1:0] mem_wdat_data = {rul_wdat_data, tro_wdat_data, flw_wdat_data};

  wire [CLIENTS-1:0] mem_rd_ready;
  wire [CLIENTS-1:0] mem_wr_ready;
  wire [CLIENTS-1:0] mem_wdat_ready;

  assign {rul_rd_ready, tro_rd_ready, flw_rd_ready} = mem_rd_ready;
  assign {rul_wr_ready, tro_wr_ready, flw_wr_ready} = mem_wr_ready;
  assign {rul_wdat_ready, tro_wdat_ready, flw_wdat_ready} = mem_wdat_ready;

  // Read queues

  wire [CLIENTS-1:0] mem_head_valid;
  wire [CLIENTS*DRAM_ADDR_W-1:0] mem_head_addr;
  wire [CLIENTS*MEM_LEN_W-1:0] mem_head_len;
  wire [CLIENTS*MEM_TAG_W-1:0] mem_head_tag;
  wire [CLIENTS*LINE_W-1:0] mem_head_first_line;
  wire [CLIENTS*LINE_W-1:0] mem_head_last_line;
  wire [CLIENTS-1:0] mem_read_hazard;
  wire [CLIENTS-1:0] mem_ar_grant;
  wire mem_ar_in_ready;
  wire [CLIENTS-1:0] mem_rd_issue = mem_ar_grant & {CLIENTS{mem_ar_in_ready}};
  wire [CLIENTS-1:0] mem_read_eligible = mem_head_valid & ~mem_read_hazard;

  generate
    for (g = 0; g < CLIENTS; g = g + 1) begin : g_rdq
      mw_mem_rdq #(
          .RBUF_BEATS((g == 0) ? FLW_RBUF_BEATS : ((g == 1) ? TRO_RBUF_BEATS : RUL_RBUF_BEATS))
      ) u_rdq (
          .clk            (clk),
          .rst_n          (rst_n),
          .rd_valid       (mem_rd_valid[g]),
          .rd_ready       (mem_rd_ready[g]),
          .rd_addr        (mem_rd_addr[g*DRAM_ADDR_W+:DRAM_ADDR_W]),
          .rd_len         (mem_rd_len[g*MEM_LEN_W+:MEM_LEN_W]),
          .rd_tag         (mem_rd_tag[g*MEM_TAG_W+:MEM_TAG_W]),
          .rdat_free      (mem_rdat_free[g]),
          .head_valid     (mem_head_valid[g]),
          .head_addr      (mem_head_addr[g*DRAM_ADDR_W+:DRAM_ADDR_W]),
          .head_len       (mem_head_len[g*MEM_LEN_W+:MEM_LEN_W]),
          .head_tag       (mem_head_tag[g*MEM_TAG_W+:MEM_TAG_W]),
          .head_first_line(mem_head_first_line[g*LINE_W+:LINE_W]),
          .head_last_line (mem_head_last_line[g*LINE_W+:LINE_W]),
          .issue          (mem_rd_issue[g]),
          /* verilator lint_off PINCONNECTEMPTY */
          // The credit is read by the bound checker only
          .credit         ()
          /* verilator lint_on PINCONNECTEMPTY */
      );
    end
  endgenerate

  // Read address arbitration
  mw_arb_rr #(
      .N(CLIENTS)
  ) u_ar_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (mem_read_eligible),
      .advance(mem_ar_in_ready),
      .grant  (mem_ar_grant)
  );

  reg [AREQ_W-1:0] mem_ar_in_data;
  wire mem_ar_out_valid;
  wire [AREQ_W-1:0] mem_ar_out_data;

  always @* begin
    mem_ar_in_data = {AREQ_W{1'b0}};
    for (c = 0; c < CLIENTS; c = c + 1) begin
      if (mem_ar_grant[c]) begin
        mem_ar_in_data = {
          c[MEM_CLIENT_W-1:0],
          mem_head_tag[c*MEM_TAG_W+:MEM_TAG_W],
          mem_head_len[c*MEM_LEN_W+:MEM_LEN_W],
          mem_head_addr[c*DRAM_ADDR_W+:DRAM_ADDR_W]
        };
      end
    end
  end

  mw_skid #(
      .WIDTH(AREQ_W)
  ) u_ar_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (|mem_read_eligible),
      .in_ready (mem_ar_in_ready),
      .in_data  (mem_ar_in_data),
      .out_valid(mem_ar_out_valid),
      .out_ready(m_axi_arready),
      .out_data (mem_ar_out_data)
  );

  assign m_axi_arvalid = mem_ar_out_valid;
  assign m_axi_araddr = mem_ar_out_data[DRAM_ADDR_W-1:0];
  assign m_axi_arlen = mem_ar_out_data[DRAM_ADDR_W+:MEM_LEN_W];
  assign m_axi_arid = mem_ar_out_data[DRAM_ADDR_W+MEM_LEN_W+:DRAM_ID_W];
  assign m_axi_arsize = AXI_SIZE_64;
  assign m_axi_arburst = AXI_BURST_INCR;

  // Read data, registered and routed by the client field of the ID

  reg mem_r_valid_s1;
  reg [DRAM_ID_W-1:0] mem_r_id_s1;
  reg [DRAM_DATA_W-1:0] mem_r_data_s1;
  reg mem_r_err_s1;
  reg mem_r_last_s1;
  reg mem_r_burst_err_s1;
  reg [IDS-1:0] mem_r_err_seen;

  wire mem_r_take = m_axi_rvalid && mem_running;
  wire mem_r_err = m_axi_rresp[1];

  assign m_axi_rready = mem_running;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_r_valid_s1 <= 1'b0;
      mem_r_id_s1 <= {DRAM_ID_W{1'b0}};
      mem_r_err_s1 <= 1'b0;
      mem_r_last_s1 <= 1'b0;
      mem_r_burst_err_s1 <= 1'b0;
      mem_r_err_seen <= {IDS{1'b0}};
    end else begin
      mem_r_valid_s1 <= mem_r_take;
      if (mem_r_take) begin
        mem_r_id_s1 <= m_axi_rid;
        mem_r_err_s1 <= mem_r_err;
        mem_r_last_s1 <= m_axi_rlast;
        mem_r_burst_err_s1 <= m_axi_rlast && (mem_r_err || mem_r_err_seen[m_axi_rid]);
        mem_r_err_seen[m_axi_rid] <= !m_axi_rlast && (mem_r_err || mem_r_err_seen[m_axi_rid]);
      end
    end
  end

  always @(posedge clk) begin
    if (mem_r_take) begin
      mem_r_data_s1 <= m_axi_rdata;
    end
  end

  wire [MEM_CLIENT_W-1:0] mem_r_client_s1 = mem_r_id_s1[DRAM_ID_W-1-:MEM_CLIENT_W];

  assign flw_rdat_valid = mem_r_valid_s1 && (mem_r_client_s1 == MEM_CLIENT_FLW);
  assign tro_rdat_valid = mem_r_valid_s1 && (mem_r_client_s1 == MEM_CLIENT_TRO);
  assign rul_rdat_valid = mem_r_valid_s1 && (mem_r_client_s1 == MEM_CLIENT_RUL);
  assign flw_rdat_data  = mem_r_data_s1;
  assign tro_rdat_data  = mem_r_data_s1;
  assign rul_rdat_data  = mem_r_data_s1;
  assign flw_rdat_tag   = mem_r_id_s1[MEM_TAG_W-1:0];
  assign tro_rdat_tag   = mem_r_id_s1[MEM_TAG_W-1:0];
  assign rul_rdat_tag   = mem_r_id_s1[MEM_TAG_W-1:0];
  assign flw_rdat_last  = mem_r_last_s1;
  assign tro_rdat_last  = mem_r_last_s1;
  assign rul_rdat_last  = mem_r_last_s1;
  assign flw_rdat_err   = mem_r_err_s1;
  assign tro_rdat_err   = mem_r_err_s1;
  assign rul_rdat_err   = mem_r_err_s1;

  // Write requests go straight into the table, one a cycle, so a write is in
  // flight from the cycle it is accepted.

  wire [CLIENTS*WREQ_W-1:0] mem_wreq_data;
  wire [CLIENTS-1:0] mem_wr_grant;
  wire mem_wtab_full;
  wire mem_aw_fifo_ready;
  wire mem_worder_ready;
  wire mem_wr_accept_room = !mem_wtab_full && mem_aw_fifo_ready && mem_worder_ready;
  wire [CLIENTS-1:0] mem_wr_accept = mem_wr_grant & {CLIENTS{mem_wr_accept_room}};

  assign mem_wr_ready = mem_wr_accept;

  generate
    for (g = 0; g < CLIENTS; g = g + 1) begin : g_wreq
      wire [LINE_W-1:0] last_line = mem_wr_addr[g*DRAM_ADDR_W+LINE_SHIFT+:LINE_W] +
          {{(LINE_W - MEM_LEN_W) {1'b0}}, mem_wr_len[g*MEM_LEN_W+:MEM_LEN_W]};

      assign mem_wreq_data[g*WREQ_W+:WREQ_W] = {
        last_line,
        mem_wr_tag[g*MEM_TAG_W+:MEM_TAG_W],
        mem_wr_len[g*MEM_LEN_W+:MEM_LEN_W],
        mem_wr_addr[g*DRAM_ADDR_W+:DRAM_ADDR_W]
      };
    end
  endgenerate

  // Write acceptance, one a cycle
  mw_arb_rr #(
      .N(CLIENTS)
  ) u_aw_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (mem_wr_valid),
      .advance(mem_wr_accept_room),
      .grant  (mem_wr_grant)
  );

  reg [WREQ_W-1:0] mem_wsel_data;
  reg [MEM_CLIENT_W-1:0] mem_wsel_client;

  always @* begin
    mem_wsel_data   = {WREQ_W{1'b0}};
    mem_wsel_client = {MEM_CLIENT_W{1'b0}};
    for (d = 0; d < CLIENTS; d = d + 1) begin
      if (mem_wr_grant[d]) begin
        mem_wsel_data   = mem_wreq_data[d*WREQ_W+:WREQ_W];
        mem_wsel_client = d[MEM_CLIENT_W-1:0];
      end
    end
  end

  wire mem_wr_accept_any = |mem_wr_accept;
  wire [DRAM_ADDR_W-1:0] mem_wsel_addr = mem_wsel_data[DRAM_ADDR_W-1:0];
  wire [MEM_LEN_W-1:0] mem_wsel_len = mem_wsel_data[DRAM_ADDR_W+:MEM_LEN_W];
  wire [MEM_TAG_W-1:0] mem_wsel_tag = mem_wsel_data[DRAM_ADDR_W+MEM_LEN_W+:MEM_TAG_W];
  wire [LINE_W-1:0] mem_wsel_last_line = mem_wsel_data[WREQ_W-1-:LINE_W];
  wire [DRAM_ID_W-1:0] mem_wsel_id = {mem_wsel_client, mem_wsel_tag};

  // Outstanding writes

  reg mem_b_valid_s1;
  reg [DRAM_ID_W-1:0] mem_b_id_s1;
  reg mem_b_err_s1;
  wire mem_b_found;
  wire [WRITE_COUNT_W-1:0] mem_writes_open;

  mw_mem_wtab #(
      .ENTRIES(WRITES_MAX)
  ) u_wtab (
      .clk             (clk),
      .rst_n           (rst_n),
      .alloc_valid     (mem_wr_accept_any),
      .alloc_id        (mem_wsel_id),
      .alloc_first_line(mem_wsel_addr[DRAM_ADDR_W-1:LINE_SHIFT]),
      .alloc_last_line (mem_wsel_last_line),
      .full            (mem_wtab_full),
      .release_valid   (mem_b_valid_s1),
      .release_id      (mem_b_id_s1),
      .release_found   (mem_b_found),
      .check_first_line(mem_head_first_line),
      .check_last_line (mem_head_last_line),
      .hazard          (mem_read_hazard),
      .occupied        (mem_writes_open)
  );

  // Write address queue
  wire [2:0] mem_aw_count;
  wire [AREQ_W-1:0] mem_aw_data;

  mw_fifo #(
      .WIDTH(AREQ_W),
      .DEPTH(4),
      .CNT_W(3)
  ) u_aw_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(mem_wr_accept_any),
      .wr_ready(mem_aw_fifo_ready),
      .wr_data ({mem_wsel_id, mem_wsel_len, mem_wsel_addr}),
      .rd_valid(m_axi_awvalid),
      .rd_ready(m_axi_awready),
      .rd_data (mem_aw_data),
      .count   (mem_aw_count)
  );

  assign m_axi_awaddr = mem_aw_data[DRAM_ADDR_W-1:0];
  assign m_axi_awlen = mem_aw_data[DRAM_ADDR_W+:MEM_LEN_W];
  assign m_axi_awid = mem_aw_data[DRAM_ADDR_W+MEM_LEN_W+:DRAM_ID_W];
  assign m_axi_awsize = AXI_SIZE_64;
  assign m_axi_awburst = AXI_BURST_INCR;

  // Write data order, one entry per accepted write
  wire [2:0] mem_worder_count;
  wire mem_worder_valid;
  wire [WORDER_W-1:0] mem_worder_data;
  wire mem_w_beat_done;
  reg [MEM_LEN_W-1:0] mem_w_beat;

  wire [MEM_CLIENT_W-1:0] mem_w_client = mem_worder_data[WORDER_W-1-:MEM_CLIENT_W];
  wire [MEM_LEN_W-1:0] mem_w_len = mem_worder_data[MEM_LEN_W-1:0];
  wire mem_w_last = (mem_w_beat == mem_w_len);

  mw_fifo #(
      .WIDTH(WORDER_W),
      .DEPTH(4),
      .CNT_W(3)
  ) u_worder (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(mem_wr_accept_any),
      .wr_ready(mem_worder_ready),
      .wr_data ({mem_wsel_client, mem_wsel_len}),
      .rd_valid(mem_worder_valid),
      .rd_ready(mem_w_beat_done && mem_w_last),
      .rd_data (mem_worder_data),
      .count   (mem_worder_count)
  );

  // Write beats from the client at the head of the order
  wire mem_w_in_ready;
  reg mem_w_in_valid;
  reg [DRAM_DATA_W-1:0] mem_w_in_data;
  wire mem_w_out_valid;
  wire [WBEAT_W-1:0] mem_w_out_data;

  generate
    for (g = 0; g < CLIENTS; g = g + 1) begin : g_wdat
      assign mem_wdat_ready[g] = mem_worder_valid && mem_w_in_ready &&
          (mem_w_client == g[MEM_CLIENT_W-1:0]);
    end
  endgenerate

  always @* begin
    mem_w_in_valid = 1'b0;
    mem_w_in_data  = {DRAM_DATA_W{1'b0}};
    for (e = 0; e < CLIENTS; e = e + 1) begin
      if (mem_w_client == e[MEM_CLIENT_W-1:0]) begin
        mem_w_in_valid = mem_worder_valid && mem_wdat_valid[e];
        mem_w_in_data  = mem_wdat_data[e*DRAM_DATA_W+:DRAM_DATA_W];
      end
    end
  end

  assign mem_w_beat_done = mem_w_in_valid && mem_w_in_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_w_beat <= {MEM_LEN_W{1'b0}};
    end else if (mem_w_beat_done) begin
      mem_w_beat <= mem_w_last ? {MEM_LEN_W{1'b0}} : mem_w_beat + BEAT_ONE;
    end
  end

  mw_skid #(
      .WIDTH(WBEAT_W)
  ) u_w_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mem_w_in_valid),
      .in_ready (mem_w_in_ready),
      .in_data  ({mem_w_last, mem_w_in_data}),
      .out_valid(mem_w_out_valid),
      .out_ready(m_axi_wready),
      .out_data (mem_w_out_data)
  );

  assign m_axi_wvalid = mem_w_out_valid;
  assign m_axi_wdata  = mem_w_out_data[DRAM_DATA_W-1:0];
  assign m_axi_wlast  = mem_w_out_data[DRAM_DATA_W];
  assign m_axi_wstrb  = {DRAM_DATA_W / 8{1'b1}};

  // Write responses, registered and routed like read data
  assign m_axi_bready = mem_running;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_b_valid_s1 <= 1'b0;
      mem_b_id_s1 <= {DRAM_ID_W{1'b0}};
      mem_b_err_s1 <= 1'b0;
    end else begin
      mem_b_valid_s1 <= m_axi_bvalid && mem_running;
      if (m_axi_bvalid && mem_running) begin
        mem_b_id_s1  <= m_axi_bid;
        mem_b_err_s1 <= m_axi_bresp[1];
      end
    end
  end

  wire [MEM_CLIENT_W-1:0] mem_b_client_s1 = mem_b_id_s1[DRAM_ID_W-1-:MEM_CLIENT_W];

  assign flw_b_valid = mem_b_valid_s1 && (mem_b_client_s1 == MEM_CLIENT_FLW);
  assign tro_b_valid = mem_b_valid_s1 && (mem_b_client_s1 == MEM_CLIENT_TRO);
  assign rul_b_valid = mem_b_valid_s1 && (mem_b_client_s1 == MEM_CLIENT_RUL);
  assign flw_b_tag   = mem_b_id_s1[MEM_TAG_W-1:0];
  assign tro_b_tag   = mem_b_id_s1[MEM_TAG_W-1:0];
  assign rul_b_tag   = mem_b_id_s1[MEM_TAG_W-1:0];
  assign flw_b_err   = mem_b_err_s1;
  assign tro_b_err   = mem_b_err_s1;
  assign rul_b_err   = mem_b_err_s1;

  // Events
  reg [3:0] mem_evt;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_evt <= 4'd0;
    end else begin
      mem_evt[EVT_READ] <= |mem_rd_issue;
      mem_evt[EVT_WRITE] <= mem_wr_accept_any;
      mem_evt[EVT_READ_ERR] <= mem_r_valid_s1 && mem_r_burst_err_s1;
      mem_evt[EVT_WRITE_ERR] <= mem_b_valid_s1 && mem_b_err_s1;
    end
  end

  assign evt = mem_evt;

  // The bound checker reads these. EXOKAY is taken as OKAY, and the client's
  // last flag is checked against the beat count rather than used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire mem_unused = &{
    flw_wdat_last,
    tro_wdat_last,
    rul_wdat_last,
    m_axi_bresp[0],
    m_axi_rresp[0],
    mem_b_found,
    mem_writes_open,
    mem_aw_count,
    mem_worder_count
  };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
