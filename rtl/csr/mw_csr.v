// Control registers: AXI4-Lite slave, configuration, table writes and event counters
//
// Writes take their address and data in either order and complete the cycle
// after both are held. Reads take three cycles. A read of either half of a
// counter keeps the other half of the same sample for the next read of it.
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
    held_done_valid,
    held_done_epoch,
    sent_valid,
    sent_epoch,
    lost_valid,
    lost_epoch,
    swap_irq_next,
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
    mirror_post,
    irq_count,
    irq_timer,
    irq_enable_next,
    irq_ack,
    alert_prod,
    mirror_prod,
    irq_status,
    init_done,
    evt,
    csr_evt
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
  input wire held_done_valid;
  input wire [EPOCH_W-1:0] held_done_epoch;
  input wire sent_valid;
  input wire [EPOCH_W-1:0] sent_epoch;
  input wire lost_valid;
  input wire [EPOCH_W-1:0] lost_epoch;
  output wire swap_irq_next;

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
  output wire [15:0] mirror_post;
  output wire [15:0] irq_count;
  output wire [15:0] irq_timer;
  output wire [1:0] irq_enable_next;
  output wire [1:0] irq_ack;

  // Status
  input wire [15:0] alert_prod;
  input wire [15:0] mirror_prod;
  input wire [1:0] irq_status;
  input wire init_done;
  input wire [EVT_W-1:0] evt;
  output wire [1:0] csr_evt;

  parameter integer COUNTERS = 104;

  localparam [31:0] ID_VALUE = 32'h4D57_0001;
  localparam [15:0] TICK_DIV_RESET = 16'd40000;
  localparam [1:0] RESP_OKAY = 2'b00;

  // Register words below the counters, 0x000 to 0x1FC
  localparam integer MAP_WORDS = 128;
  localparam integer WORD_W = 7;
  localparam [CSR_ADDR_W-1:9] MAP_PAGE = 7'd0;
  localparam [CSR_ADDR_W-1:10] COUNTER_PAGE = REG_COUNTER_BASE[CSR_ADDR_W-1:10];
  localparam integer COUNTER_SEL_W = 7;
  localparam [WORD_W-1:0] W_ID = REG_ID[8:2];
  localparam [WORD_W-1:0] W_STATUS = REG_STATUS[8:2];
  localparam [WORD_W-1:0] W_CONTROL = REG_CONTROL[8:2];
  localparam [WORD_W-1:0] W_EPOCH = REG_EPOCH[8:2];
  localparam [WORD_W-1:0] W_PARSE_ACTION = REG_PARSE_ACTION[8:2];
  localparam [WORD_W-1:0] W_FAIL_MODE = REG_FAIL_MODE[8:2];
  localparam [WORD_W-1:0] W_HOLD_TIMEOUT = REG_HOLD_TIMEOUT[8:2];
  localparam [WORD_W-1:0] W_IDLE_TIMEOUT = REG_IDLE_TIMEOUT[8:2];
  localparam [WORD_W-1:0] W_CLOSE_TIMEOUT = REG_CLOSE_TIMEOUT[8:2];
  localparam [WORD_W-1:0] W_AGING_RATE = REG_AGING_RATE[8:2];
  localparam [WORD_W-1:0] W_TICK_DIV = REG_TICK_DIV[8:2];
  localparam [WORD_W-1:0] W_DIR_BASE_LO = REG_DIR_BASE_LO[8:2];
  localparam [WORD_W-1:0] W_DIR_BASE_HI = REG_DIR_BASE_HI[8:2];
  localparam [WORD_W-1:0] W_CTX_BASE_LO = REG_CTX_BASE_LO[8:2];
  localparam [WORD_W-1:0] W_CTX_BASE_HI = REG_CTX_BASE_HI[8:2];
  localparam [WORD_W-1:0] W_SET_BASE_LO = REG_SET_BASE_LO[8:2];
  localparam [WORD_W-1:0] W_SET_BASE_HI = REG_SET_BASE_HI[8:2];
  localparam [WORD_W-1:0] W_HELD_BASE_LO = REG_HELD_BASE_LO[8:2];
  localparam [WORD_W-1:0] W_HELD_BASE_HI = REG_HELD_BASE_HI[8:2];
  localparam [WORD_W-1:0] W_STASH_BASE_LO = REG_STASH_BASE_LO[8:2];
  localparam [WORD_W-1:0] W_STASH_BASE_HI = REG_STASH_BASE_HI[8:2];
  localparam [WORD_W-1:0] W_BUCKETS_LOG2 = REG_BUCKETS_LOG2[8:2];
  localparam [WORD_W-1:0] W_FLOW_START = REG_FLOW_START[8:2];
  localparam [WORD_W-1:0] W_ALERT_BASE_LO = REG_ALERT_BASE_LO[8:2];
  localparam [WORD_W-1:0] W_ALERT_BASE_HI = REG_ALERT_BASE_HI[8:2];
  localparam [WORD_W-1:0] W_ALERT_SIZE_LOG2 = REG_ALERT_SIZE_LOG2[8:2];
  localparam [WORD_W-1:0] W_ALERT_PROD = REG_ALERT_PROD[8:2];
  localparam [WORD_W-1:0] W_ALERT_CONS = REG_ALERT_CONS[8:2];
  localparam [WORD_W-1:0] W_IRQ_COUNT = REG_IRQ_COUNT[8:2];
  localparam [WORD_W-1:0] W_IRQ_TIMER = REG_IRQ_TIMER[8:2];
  localparam [WORD_W-1:0] W_IRQ_STATUS = REG_IRQ_STATUS[8:2];
  localparam [WORD_W-1:0] W_IRQ_ENABLE = REG_IRQ_ENABLE[8:2];
  localparam [WORD_W-1:0] W_MIRROR_BASE_LO = REG_MIRROR_BASE_LO[8:2];
  localparam [WORD_W-1:0] W_MIRROR_BASE_HI = REG_MIRROR_BASE_HI[8:2];
  localparam [WORD_W-1:0] W_MIRROR_SIZE_LOG2 = REG_MIRROR_SIZE_LOG2[8:2];
  localparam [WORD_W-1:0] W_MIRROR_PROD = REG_MIRROR_PROD[8:2];
  localparam [WORD_W-1:0] W_MIRROR_POST = REG_MIRROR_POST[8:2];
  localparam [WORD_W-1:0] W_TBL_SELECT = REG_TBL_SELECT[8:2];
  localparam [WORD_W-1:0] W_TBL_ADDR = REG_TBL_ADDR[8:2];
  localparam [WORD_W-1:0] W_TBL_COMMAND = REG_TBL_COMMAND[8:2];
  localparam [WORD_W-1:0] W_TBL_DATA0 = REG_TBL_DATA0[8:2];

  localparam integer TBL_BANK_BIT = 8;
  localparam integer BASE_HI_W = DRAM_ADDR_W - 32;
  localparam integer IRQ_BITS = 3;

  // Frames of one epoch in flight: at most one per buffer cell or held slot
  localparam integer FLIGHT_W = 17;

  // Own event bits
  localparam integer EV_SWAP = 0;
  localparam integer EV_SWAP_REFUSED = 1;

  integer i;

  // Up to two frames counted in and three leaving a cycle. The step, -3 to
  // +2, is summed in 3 bits first, so the count takes a single add.
  function [FLIGHT_W-1:0] flight_step;
    input [FLIGHT_W-1:0] count;
    input up_stamp;
    input up_sent;
    input down_done;
    input down_held;
    input down_lost;
    reg [2:0] step;
    begin
      step = {2'b00, up_stamp} + {2'b00, up_sent} - {2'b00, down_done} - {2'b00, down_held} -
          {2'b00, down_lost};
      flight_step = count + {{(FLIGHT_W - 3) {step[2]}}, step};
    end
  endfunction

  function [31:0] merge_bytes;
    input [31:0] old_value;
    input [31:0] new_value;
    input [3:0] strobe;
    integer b;
    begin
      for (b = 0; b < 4; b = b + 1) begin
        merge_bytes[8*b+:8] = strobe[b] ? new_value[8*b+:8] : old_value[8*b+:8];
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // AXI4-Lite handshakes

  reg csr_running;
  reg csr_aw_full;
  reg [CSR_ADDR_W-1:0] csr_aw_addr;
  reg csr_w_full;
  reg [31:0] csr_w_data;
  reg [3:0] csr_w_strb;
  reg csr_b_valid;
  reg csr_rd_pend;
  reg csr_rd_wait;
  reg [CSR_ADDR_W-1:0] csr_rd_addr;
  reg csr_r_valid;
  reg [31:0] csr_r_data;

  wire csr_aw_take = s_axil_awvalid && s_axil_awready;
  wire csr_w_take = s_axil_wvalid && s_axil_wready;
  wire csr_ar_take = s_axil_arvalid && s_axil_arready;
  wire csr_wr_fire = csr_aw_full && csr_w_full;

  assign s_axil_awready = csr_running && !csr_aw_full && !csr_b_valid;
  assign s_axil_wready  = csr_running && !csr_w_full && !csr_b_valid;
  assign s_axil_bvalid  = csr_b_valid;
  assign s_axil_bresp   = RESP_OKAY;
  assign s_axil_arready = csr_running && !csr_rd_pend && !csr_rd_wait && !csr_r_valid;
  assign s_axil_rvalid  = csr_r_valid;
  assign s_axil_rdata   = csr_r_data;
  assign s_axil_rresp   = RESP_OKAY;

  // Nothing is accepted while in reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_running <= 1'b0;
    end else begin
      csr_running <= 1'b1;
    end
  end

  // Write address and data, in either order
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_aw_full <= 1'b0;
      csr_aw_addr <= {CSR_ADDR_W{1'b0}};
      csr_w_full  <= 1'b0;
      csr_w_data  <= 32'd0;
      csr_w_strb  <= 4'd0;
      csr_b_valid <= 1'b0;
    end else begin
      if (csr_aw_take) begin
        csr_aw_full <= 1'b1;
        csr_aw_addr <= s_axil_awaddr;
      end else if (csr_wr_fire) begin
        csr_aw_full <= 1'b0;
      end

      if (csr_w_take) begin
        csr_w_full <= 1'b1;
        csr_w_data <= s_axil_wdata;
        csr_w_strb <= s_axil_wstrb;
      end else if (csr_wr_fire) begin
        csr_w_full <= 1'b0;
      end

      if (csr_wr_fire) begin
        csr_b_valid <= 1'b1;
      end else if (s_axil_bready) begin
        csr_b_valid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Register file

  reg csr_parse_action_q;
  reg [15:0] csr_fail_mode_q;
  reg [15:0] csr_hold_timeout_q;
  reg [15:0] csr_idle_timeout_q;
  reg [15:0] csr_close_timeout_q;
  reg [15:0] csr_aging_rate_q;
  reg [15:0] csr_tick_div_q;
  reg [DRAM_ADDR_W-1:0] csr_dir_base_q;
  reg [DRAM_ADDR_W-1:0] csr_ctx_base_q;
  reg [DRAM_ADDR_W-1:0] csr_set_base_q;
  reg [DRAM_ADDR_W-1:0] csr_held_base_q;
  reg [DRAM_ADDR_W-1:0] csr_stash_base_q;
  reg [4:0] csr_buckets_log2_q;
  reg [63:0] csr_alert_base_q;
  reg [4:0] csr_alert_size_log2_q;
  reg [15:0] csr_alert_cons_q;
  reg [15:0] csr_irq_count_q;
  reg [15:0] csr_irq_timer_q;
  reg [IRQ_BITS-1:0] csr_irq_enable_q;
  reg [63:0] csr_mirror_base_q;
  reg [4:0] csr_mirror_size_log2_q;
  reg [15:0] csr_mirror_post_q;
  reg [TBL_ID_W-1:0] csr_tbl_id_q;
  reg csr_tbl_bank_q;
  reg [TBL_ADDR_W-1:0] csr_tbl_addr_q;
  reg [TBL_DATA_W-1:0] csr_tbl_data_q;

  reg csr_tbl_valid_q;
  reg csr_flow_start_q;
  reg csr_clear_q;
  reg [1:0] csr_irq_ack_q;

  // Epoch state, written in the swap block below
  reg [EPOCH_W-1:0] csr_epoch_q;
  reg csr_swap_pending_q;
  reg csr_swap_irq_q;

  // Read view of the register words, unlisted words read 0
  reg [32*MAP_WORDS-1:0] csr_map;

  always @(*) begin
    csr_map = {32 * MAP_WORDS{1'b0}};
    csr_map[32*W_ID+:32] = ID_VALUE;
    csr_map[32*W_STATUS+STATUS_INIT_DONE] = init_done;
    csr_map[32*W_STATUS+STATUS_SWAP_PENDING] = csr_swap_pending_q;
    csr_map[32*W_STATUS+STATUS_ACTIVE_BANK] = csr_epoch_q[0];
    csr_map[32*W_EPOCH+:EPOCH_W] = csr_epoch_q;
    csr_map[32*W_PARSE_ACTION] = csr_parse_action_q;
    csr_map[32*W_FAIL_MODE+:16] = csr_fail_mode_q;
    csr_map[32*W_HOLD_TIMEOUT+:16] = csr_hold_timeout_q;
    csr_map[32*W_IDLE_TIMEOUT+:16] = csr_idle_timeout_q;
    csr_map[32*W_CLOSE_TIMEOUT+:16] = csr_close_timeout_q;
    csr_map[32*W_AGING_RATE+:16] = csr_aging_rate_q;
    csr_map[32*W_TICK_DIV+:16] = csr_tick_div_q;
    csr_map[32*W_DIR_BASE_LO+:32] = csr_dir_base_q[31:0];
    csr_map[32*W_DIR_BASE_HI+:BASE_HI_W] = csr_dir_base_q[DRAM_ADDR_W-1:32];
    csr_map[32*W_CTX_BASE_LO+:32] = csr_ctx_base_q[31:0];
    csr_map[32*W_CTX_BASE_HI+:BASE_HI_W] = csr_ctx_base_q[DRAM_ADDR_W-1:32];
    csr_map[32*W_SET_BASE_LO+:32] = csr_set_base_q[31:0];
    csr_map[32*W_SET_BASE_HI+:BASE_HI_W] = csr_set_base_q[DRAM_ADDR_W-1:32];
    csr_map[32*W_HELD_BASE_LO+:32] = csr_held_base_q[31:0];
    csr_map[32*W_HELD_BASE_HI+:BASE_HI_W] = csr_held_base_q[DRAM_ADDR_W-1:32];
    csr_map[32*W_STASH_BASE_LO+:32] = csr_stash_base_q[31:0];
    csr_map[32*W_STASH_BASE_HI+:BASE_HI_W] = csr_stash_base_q[DRAM_ADDR_W-1:32];
    csr_map[32*W_BUCKETS_LOG2+:5] = csr_buckets_log2_q;
    csr_map[32*W_ALERT_BASE_LO+:32] = csr_alert_base_q[31:0];
    csr_map[32*W_ALERT_BASE_HI+:32] = csr_alert_base_q[63:32];
    csr_map[32*W_ALERT_SIZE_LOG2+:5] = csr_alert_size_log2_q;
    csr_map[32*W_ALERT_PROD+:16] = alert_prod;
    csr_map[32*W_ALERT_CONS+:16] = csr_alert_cons_q;
    csr_map[32*W_IRQ_COUNT+:16] = csr_irq_count_q;
    csr_map[32*W_IRQ_TIMER+:16] = csr_irq_timer_q;
    csr_map[32*W_IRQ_STATUS+:2] = irq_status;
    csr_map[32*W_IRQ_STATUS+IRQ_SWAP] = csr_swap_irq_q;
    csr_map[32*W_IRQ_ENABLE+:IRQ_BITS] = csr_irq_enable_q;
    csr_map[32*W_MIRROR_BASE_LO+:32] = csr_mirror_base_q[31:0];
    csr_map[32*W_MIRROR_BASE_HI+:32] = csr_mirror_base_q[63:32];
    csr_map[32*W_MIRROR_SIZE_LOG2+:5] = csr_mirror_size_log2_q;
    csr_map[32*W_MIRROR_PROD+:16] = mirror_prod;
    csr_map[32*W_MIRROR_POST+:16] = csr_mirror_post_q;
    csr_map[32*W_TBL_SELECT+:TBL_ID_W] = csr_tbl_id_q;
    csr_map[32*W_TBL_SELECT+TBL_BANK_BIT] = csr_tbl_bank_q;
    csr_map[32*W_TBL_ADDR+:TBL_ADDR_W] = csr_tbl_addr_q;
    csr_map[32*W_TBL_DATA0+:TBL_DATA_W] = csr_tbl_data_q;
  end

  // Write decode
  wire csr_wr_in_map = (csr_aw_addr[CSR_ADDR_W-1:9] == MAP_PAGE);
  wire [WORD_W-1:0] csr_wr_word = csr_aw_addr[8:2];
  wire [31:0] csr_wr_old = csr_map[32*csr_wr_word+:32];
  wire [31:0] csr_wr_value = merge_bytes(csr_wr_old, csr_w_data, csr_w_strb);
  wire csr_wr_low_byte = csr_w_strb[0];

  wire [MAP_WORDS-1:0] csr_wr_hit = (csr_wr_fire && csr_wr_in_map) ?
      ({{(MAP_WORDS - 1) {1'b0}}, 1'b1} << csr_wr_word) : {MAP_WORDS{1'b0}};

  // IRQ_ENABLE takes its bits straight from byte 0 rather than through the
  // read-back mux, because its next value feeds the interrupt pin's flop in mw_hif
  wire [IRQ_BITS-1:0] csr_irq_enable_next = (csr_wr_hit[W_IRQ_ENABLE] && csr_wr_low_byte) ?
      csr_w_data[IRQ_BITS-1:0] : csr_irq_enable_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_parse_action_q <= 1'b0;
      csr_fail_mode_q <= 16'd0;
      csr_hold_timeout_q <= 16'd0;
      csr_idle_timeout_q <= 16'd0;
      csr_close_timeout_q <= 16'd0;
      csr_aging_rate_q <= 16'd0;
      csr_tick_div_q <= TICK_DIV_RESET;
      csr_dir_base_q <= {DRAM_ADDR_W{1'b0}};
      csr_ctx_base_q <= {DRAM_ADDR_W{1'b0}};
      csr_set_base_q <= {DRAM_ADDR_W{1'b0}};
      csr_held_base_q <= {DRAM_ADDR_W{1'b0}};
      csr_stash_base_q <= {DRAM_ADDR_W{1'b0}};
      csr_buckets_log2_q <= 5'd0;
      csr_alert_base_q <= 64'd0;
      csr_alert_size_log2_q <= 5'd0;
      csr_alert_cons_q <= 16'd0;
      csr_irq_count_q <= 16'd0;
      csr_irq_timer_q <= 16'd0;
      csr_irq_enable_q <= {IRQ_BITS{1'b0}};
      csr_mirror_base_q <= 64'd0;
      csr_mirror_size_log2_q <= 5'd0;
      csr_mirror_post_q <= 16'd0;
      csr_tbl_id_q <= {TBL_ID_W{1'b0}};
      csr_tbl_bank_q <= 1'b0;
      csr_tbl_addr_q <= {TBL_ADDR_W{1'b0}};
      csr_tbl_data_q <= {TBL_DATA_W{1'b0}};
    end else begin
      if (csr_wr_hit[W_PARSE_ACTION]) csr_parse_action_q <= csr_wr_value[0];
      if (csr_wr_hit[W_FAIL_MODE]) csr_fail_mode_q <= csr_wr_value[15:0];
      if (csr_wr_hit[W_HOLD_TIMEOUT]) csr_hold_timeout_q <= csr_wr_value[15:0];
      if (csr_wr_hit[W_IDLE_TIMEOUT]) csr_idle_timeout_q <= csr_wr_value[15:0];
      if (csr_wr_hit[W_CLOSE_TIMEOUT]) csr_close_timeout_q <= csr_wr_value[15:0];
      if (csr_wr_hit[W_AGING_RATE]) csr_aging_rate_q <= csr_wr_value[15:0];
      if (csr_wr_hit[W_TICK_DIV]) csr_tick_div_q <= csr_wr_value[15:0];
      if (csr_wr_hit[W_DIR_BASE_LO]) csr_dir_base_q[31:0] <= csr_wr_value;
      if (csr_wr_hit[W_DIR_BASE_HI])
        csr_dir_base_q[DRAM_ADDR_W-1:32] <= csr_wr_value[BASE_HI_W-1:0];
      if (csr_wr_hit[W_CTX_BASE_LO]) csr_ctx_base_q[31:0] <= csr_wr_value;
      if (csr_wr_hit[W_CTX_BASE_HI])
        csr_ctx_base_q[DRAM_ADDR_W-1:32] <= csr_wr_value[BASE_HI_W-1:0];
      if (csr_wr_hit[W_SET_BASE_LO]) csr_set_base_q[31:0] <= csr_wr_value;
      if (csr_wr_hit[W_SET_BASE_HI])
        csr_set_base_q[DRAM_ADDR_W-1:32] <= csr_wr_value[BASE_HI_W-1:0];
      if (csr_wr_hit[W_HELD_BASE_LO]) csr_held_base_q[31:0] <= csr_wr_value;
      if (csr_wr_hit[W_HELD_BASE_HI])
        csr_held_base_q[DRAM_ADDR_W-1:32] <= csr_wr_value[BASE_HI_W-1:0];
      if (csr_wr_hit[W_STASH_BASE_LO]) csr_stash_base_q[31:0] <= csr_wr_value;
      if (csr_wr_hit[W_STASH_BASE_HI])
        csr_stash_base_q[DRAM_ADDR_W-1:32] <= csr_wr_value[BASE_HI_W-1:0];
      if (csr_wr_hit[W_BUCKETS_LOG2]) csr_buckets_log2_q <= csr_wr_value[4:0];
      if (csr_wr_hit[W_ALERT_BASE_LO]) csr_alert_base_q[31:0] <= csr_wr_value;
      if (csr_wr_hit[W_ALERT_BASE_HI]) csr_alert_base_q[63:32] <= csr_wr_value;
      if (csr_wr_hit[W_ALERT_SIZE_LOG2]) csr_alert_size_log2_q <= csr_wr_value[4:0];
      if (csr_wr_hit[W_ALERT_CONS]) csr_alert_cons_q <= csr_wr_value[15:0];
      if (csr_wr_hit[W_IRQ_COUNT]) csr_irq_count_q <= csr_wr_value[15:0];
      if (csr_wr_hit[W_IRQ_TIMER]) csr_irq_timer_q <= csr_wr_value[15:0];
      csr_irq_enable_q <= csr_irq_enable_next;
      if (csr_wr_hit[W_MIRROR_BASE_LO]) csr_mirror_base_q[31:0] <= csr_wr_value;
      if (csr_wr_hit[W_MIRROR_BASE_HI]) csr_mirror_base_q[63:32] <= csr_wr_value;
      if (csr_wr_hit[W_MIRROR_SIZE_LOG2]) csr_mirror_size_log2_q <= csr_wr_value[4:0];
      if (csr_wr_hit[W_MIRROR_POST]) csr_mirror_post_q <= csr_wr_value[15:0];
      if (csr_wr_hit[W_TBL_SELECT]) begin
        csr_tbl_id_q   <= csr_wr_value[TBL_ID_W-1:0];
        csr_tbl_bank_q <= csr_wr_value[TBL_BANK_BIT];
      end
      if (csr_wr_hit[W_TBL_ADDR]) csr_tbl_addr_q <= csr_wr_value[TBL_ADDR_W-1:0];
      for (i = 0; i < TBL_DATA_WORDS; i = i + 1) begin
        if (csr_wr_hit[W_TBL_DATA0+i[WORD_W-1:0]]) csr_tbl_data_q[32*i+:32] <= csr_wr_value;
      end
    end
  end

  // Command pulses, one cycle each, from bits written as 1
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_tbl_valid_q <= 1'b0;
      csr_flow_start_q <= 1'b0;
      csr_clear_q <= 1'b0;
      csr_irq_ack_q <= 2'd0;
    end else begin
      csr_tbl_valid_q <= csr_wr_hit[W_TBL_COMMAND] && csr_wr_low_byte && csr_w_data[0];
      csr_flow_start_q <= csr_wr_hit[W_FLOW_START] && csr_wr_low_byte && csr_w_data[0];
      csr_clear_q <= csr_wr_hit[W_CONTROL] && csr_wr_low_byte && csr_w_data[CONTROL_COUNTER_CLEAR];
      csr_irq_ack_q <= {2{csr_wr_hit[W_IRQ_STATUS] && csr_wr_low_byte}} & csr_w_data[1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Epoch swap

  // mw_prs raises stamp the cycle after it sampled epoch, so a stamp counts
  // against the epoch of the previous cycle. Only two epochs can be in flight,
  // because a swap is refused while the previous one drains, so bit 0 tells
  // them apart.
  reg [EPOCH_W-1:0] csr_epoch_d1;
  reg [FLIGHT_W-1:0] csr_flight_0;
  reg [FLIGHT_W-1:0] csr_flight_1;
  reg [1:0] csr_evt_q;

  wire csr_stamp_0 = stamp && !csr_epoch_d1[0];
  wire csr_stamp_1 = stamp && csr_epoch_d1[0];
  wire csr_done_0 = done_valid && !done_epoch[0];
  wire csr_done_1 = done_valid && done_epoch[0];
  wire csr_held_0 = held_done_valid && !held_done_epoch[0];
  wire csr_held_1 = held_done_valid && held_done_epoch[0];
  wire csr_sent_0 = sent_valid && !sent_epoch[0];
  wire csr_sent_1 = sent_valid && sent_epoch[0];
  wire csr_lost_0 = lost_valid && !lost_epoch[0];
  wire csr_lost_1 = lost_valid && lost_epoch[0];

  wire [FLIGHT_W-1:0] csr_flight_0_next = flight_step(
      csr_flight_0, csr_stamp_0, csr_sent_0, csr_done_0, csr_held_0, csr_lost_0
  );
  wire [FLIGHT_W-1:0] csr_flight_1_next = flight_step(
      csr_flight_1, csr_stamp_1, csr_sent_1, csr_done_1, csr_held_1, csr_lost_1
  );

  // The old bank is the one not active. Its count is final once no stamp of
  // the old epoch can still arrive, which is one cycle after the flip.
  wire [FLIGHT_W-1:0] csr_flight_old = csr_epoch_q[0] ? csr_flight_0 : csr_flight_1;
  wire csr_drained = csr_swap_pending_q && (csr_epoch_d1 == csr_epoch_q) &&
      (csr_flight_old == {FLIGHT_W{1'b0}});
  // The epoch flips with the write, so the B response sees the new one
  wire csr_swap_req = csr_wr_hit[W_CONTROL] && csr_wr_low_byte && csr_w_data[CONTROL_SWAP];
  wire csr_swap_ack = csr_wr_hit[W_IRQ_STATUS] && csr_wr_low_byte && csr_w_data[IRQ_SWAP];
  wire csr_swap_take = csr_swap_req && !csr_swap_pending_q;
  wire csr_swap_refuse = csr_swap_req && csr_swap_pending_q;

  // A drain in the cycle of the clear raises the bit again
  wire csr_swap_irq_next = csr_drained || (csr_swap_irq_q && !csr_swap_ack);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_epoch_q <= {EPOCH_W{1'b0}};
      csr_epoch_d1 <= {EPOCH_W{1'b0}};
      csr_swap_pending_q <= 1'b0;
      csr_swap_irq_q <= 1'b0;
      csr_flight_0 <= {FLIGHT_W{1'b0}};
      csr_flight_1 <= {FLIGHT_W{1'b0}};
      csr_evt_q <= 2'd0;
    end else begin
      csr_epoch_d1 <= csr_epoch_q;
      csr_flight_0 <= csr_flight_0_next;
      csr_flight_1 <= csr_flight_1_next;

      if (csr_swap_take) begin
        csr_epoch_q <= csr_epoch_q + 1'b1;
        csr_swap_pending_q <= 1'b1;
      end else if (csr_drained) begin
        csr_swap_pending_q <= 1'b0;
      end

      csr_swap_irq_q <= csr_swap_irq_next;

      csr_evt_q[EV_SWAP] <= csr_swap_take;
      csr_evt_q[EV_SWAP_REFUSED] <= csr_swap_refuse;
    end
  end

  // mw_hif registers the interrupt pin from these next-cycle values
  assign swap_irq_next = csr_swap_irq_next && csr_irq_enable_next[IRQ_SWAP];
  assign csr_evt = csr_evt_q;

  // ---------------------------------------------------------------------------
  // Tick and time

  reg  [15:0] csr_tick_phase;
  reg  [15:0] csr_tick_q;
  reg  [63:0] csr_time_q;

  wire [16:0] csr_tick_phase_next = {1'b0, csr_tick_phase} + 17'd1;

  // A TICK_DIV written below the current phase ends the period at once
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_tick_phase <= 16'd0;
      csr_tick_q <= 16'd0;
      csr_time_q <= 64'd0;
    end else begin
      csr_time_q <= csr_time_q + 64'd1;
      if (csr_tick_div_q == 16'd0) begin
        csr_tick_phase <= 16'd0;
      end else if (csr_tick_phase_next >= {1'b0, csr_tick_div_q}) begin
        csr_tick_phase <= 16'd0;
        csr_tick_q <= csr_tick_q + 16'd1;
      end else begin
        csr_tick_phase <= csr_tick_phase_next[15:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Event counters and reads

  reg [31:0] csr_rd_reg_s1;
  reg csr_pair_valid;
  reg [COUNTER_SEL_W-1:0] csr_pair_index;
  reg csr_pair_high;
  reg [31:0] csr_pair_word;

  wire [63:0] csr_count_value;
  wire csr_rd_counter = (csr_rd_addr[CSR_ADDR_W-1:10] == COUNTER_PAGE);
  wire csr_rd_in_map = (csr_rd_addr[CSR_ADDR_W-1:9] == MAP_PAGE);
  wire [COUNTER_SEL_W-1:0] csr_rd_index = csr_rd_addr[9:3];
  wire csr_rd_high = csr_rd_addr[2];
  wire [31:0] csr_rd_reg = csr_map[32*csr_rd_addr[8:2]+:32];
  wire csr_pair_hit = csr_pair_valid && (csr_pair_index == csr_rd_index) &&
      (csr_pair_high == csr_rd_high);

  mw_csr_count #(
      .COUNTERS(COUNTERS)
  ) u_count (
      .clk      (clk),
      .rst_n    (rst_n),
      .evt      (evt),
      .clear    (csr_clear_q),
      .sel      (csr_rd_index),
      .sel_value(csr_count_value)
  );

  // A counter read of either half samples all 64 bits and keeps the other
  // half for the next read of that half of the same counter
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_rd_pend <= 1'b0;
      csr_rd_wait <= 1'b0;
      csr_rd_addr <= {CSR_ADDR_W{1'b0}};
      csr_rd_reg_s1 <= 32'd0;
      csr_r_valid <= 1'b0;
      csr_r_data <= 32'd0;
      csr_pair_valid <= 1'b0;
      csr_pair_index <= {COUNTER_SEL_W{1'b0}};
      csr_pair_high <= 1'b0;
      csr_pair_word <= 32'd0;
    end else begin
      if (csr_ar_take) begin
        csr_rd_pend <= 1'b1;
        csr_rd_addr <= s_axil_araddr;
      end else if (csr_rd_pend) begin
        csr_rd_pend <= 1'b0;
      end
      csr_rd_wait <= csr_rd_pend;

      if (csr_rd_pend) begin
        csr_rd_reg_s1 <= csr_rd_in_map ? csr_rd_reg : 32'd0;
      end

      if (csr_rd_wait) begin
        csr_r_valid <= 1'b1;
        if (csr_rd_counter && csr_pair_hit) begin
          csr_r_data <= csr_pair_word;
          csr_pair_valid <= 1'b0;
        end else if (csr_rd_counter) begin
          csr_r_data <= csr_rd_high ? csr_count_value[63:32] : csr_count_value[31:0];
          csr_pair_valid <= 1'b1;
          csr_pair_index <= csr_rd_index;
          csr_pair_high <= !csr_rd_high;
          csr_pair_word <= csr_rd_high ? csr_count_value[31:0] : csr_count_value[63:32];
        end else begin
          csr_r_data <= csr_rd_reg_s1;
        end
      end else if (s_axil_rready) begin
        csr_r_valid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs

  assign tbl_valid = csr_tbl_valid_q;
  assign tbl_id = csr_tbl_id_q;
  assign tbl_bank = csr_tbl_bank_q;
  assign tbl_addr = csr_tbl_addr_q;
  assign tbl_data = csr_tbl_data_q;
  assign epoch = csr_epoch_q;
  assign parse_action = csr_parse_action_q;
  assign fail_mode = csr_fail_mode_q;
  assign hold_timeout = csr_hold_timeout_q;
  assign idle_timeout = csr_idle_timeout_q;
  assign close_timeout = csr_close_timeout_q;
  assign aging_rate = csr_aging_rate_q;
  assign tick = csr_tick_q;
  assign time_now = csr_time_q;
  assign dir_base = csr_dir_base_q;
  assign ctx_base = csr_ctx_base_q;
  assign set_base = csr_set_base_q;
  assign held_base = csr_held_base_q;
  assign stash_base = csr_stash_base_q;
  assign buckets_log2 = csr_buckets_log2_q;
  assign flow_start = csr_flow_start_q;
  assign alert_base = csr_alert_base_q;
  assign alert_size_log2 = csr_alert_size_log2_q;
  assign alert_cons = csr_alert_cons_q;
  assign mirror_base = csr_mirror_base_q;
  assign mirror_size_log2 = csr_mirror_size_log2_q;
  assign mirror_post = csr_mirror_post_q;
  assign irq_count = csr_irq_count_q;
  assign irq_timer = csr_irq_timer_q;
  assign irq_enable_next = csr_irq_enable_next[1:0];
  assign irq_ack = csr_irq_ack_q;

  // Units select their bank by bit 0 of the epoch. The low address bits are
  // ignored on aligned registers.
  wire csr_unused = &{
    1'b0,
    done_epoch[EPOCH_W-1:1],
    held_done_epoch[EPOCH_W-1:1],
    sent_epoch[EPOCH_W-1:1],
    lost_epoch[EPOCH_W-1:1],
    csr_aw_addr[1:0],
    csr_rd_addr[1:0],
    csr_w_data[31:IRQ_SWAP+1]
  };

endmodule
