// DRAM reads of the miss handlers
//
// The acting handler's directory, context and set-line reads queue here for the DRAM client.
// Responses are decoded for the handler table: fingerprint matches and free ways of a
// directory line, the set lines a context needs, the full-key compare one cycle after the
// static beat, and the idle test of an aging visit. Set lines go on to mw_rul's staging buffer.
module mw_flw_read (
    clk,
    rst_n,
    req_dir_a,
    req_dir_b,
    req_ctx,
    req_set,
    req_dir_o,
    reloc_bucket,
    act,
    act_bucket_a,
    act_bucket_b,
    act_flow,
    act_set_lines,
    table_size,
    rdq_room,
    mem_rd_valid,
    mem_rd_ready,
    mem_rd_addr,
    mem_rd_len,
    mem_rd_tag,
    mem_rdat_valid,
    mem_rdat_data,
    mem_rdat_tag,
    mem_rdat_free,
    rsp,
    rsp_fingerprint,
    rsp_flush,
    rsp_set,
    rsp_set_line,
    line_match,
    line_count,
    line_free,
    rsp_set_lines,
    key_write,
    key_write_handler,
    key_write_key,
    key_ram_rd,
    fill_read,
    key_ram_data,
    key_check,
    key_check_handler,
    key_match,
    flush_key,
    tick,
    idle_timeout,
    close_timeout,
    beat_idle,
    beat_movable,
    stg_valid,
    stg_handler,
    stg_line,
    stg_data,
    dir_base,
    ctx_base,
    set_base,
    stash_base
);
  parameter integer HANDLERS = 64;
  parameter integer STASH_ENTRIES = 256;

  `include "mw_stream.vh"
  `include "mw_ctx.vh"
  `include "mw_mem_if.vh"

  localparam integer H_W = (HANDLERS > 1) ? $clog2(HANDLERS) : 1;
  localparam integer IX_W = REC_FLOW_W;
  localparam integer BKT_W = IX_W - 2;
  localparam integer FP_W = 32;
  localparam integer RDQ_W = DRAM_ADDR_W + MEM_LEN_W + MEM_TAG_W;
  localparam integer S_W = (STASH_ENTRIES > 1) ? $clog2(STASH_ENTRIES) : 1;
  localparam [MEM_LEN_W-1:0] LEN_ONE_BEAT = 8'd0;
  localparam [MEM_LEN_W-1:0] LEN_TWO_BEATS = 8'd1;

  input wire clk;
  input wire rst_n;

  // Read request of the acting handler
  input wire req_dir_a;
  input wire req_dir_b;
  input wire req_ctx;
  input wire req_set;
  input wire req_dir_o;
  input wire [BKT_W-1:0] reloc_bucket;
  input wire [H_W-1:0] act;
  input wire [BKT_W-1:0] act_bucket_a;
  input wire [BKT_W-1:0] act_bucket_b;
  input wire [IX_W-1:0] act_flow;
  input wire [2:0] act_set_lines;
  input wire [IX_W:0] table_size;
  output wire rdq_room;

  // DRAM read channel
  output wire mem_rd_valid;
  input wire mem_rd_ready;
  output wire [DRAM_ADDR_W-1:0] mem_rd_addr;
  output wire [MEM_LEN_W-1:0] mem_rd_len;
  output wire [MEM_TAG_W-1:0] mem_rd_tag;
  input wire mem_rdat_valid;
  input wire [DRAM_DATA_W-1:0] mem_rdat_data;
  input wire [MEM_TAG_W-1:0] mem_rdat_tag;
  output reg mem_rdat_free;

  // Response decode
  input wire [H_W-1:0] rsp;
  input wire [FP_W-1:0] rsp_fingerprint;
  input wire rsp_flush;
  input wire rsp_set;
  input wire [1:0] rsp_set_line;
  output reg [3:0] line_match;
  output reg [2:0] line_count;
  output reg [1:0] line_free;
  output wire [2:0] rsp_set_lines;

  // Handler keys and the full-key compare
  input wire key_write;
  input wire [H_W-1:0] key_write_handler;
  input wire [KEY_W-1:0] key_write_key;
  input wire key_ram_rd;
  input wire fill_read;
  output wire [KEY_W-1:0] key_ram_data;
  output reg key_check;
  output reg [H_W-1:0] key_check_handler;
  output wire key_match;
  output reg [KEY_W-1:0] flush_key;

  // Idle test of a state beat
  input wire [15:0] tick;
  input wire [15:0] idle_timeout;
  input wire [15:0] close_timeout;
  output wire beat_idle;
  output wire beat_movable;

  // Matched-set lines
  output reg stg_valid;
  output reg [5:0] stg_handler;
  output reg [1:0] stg_line;
  output reg [DRAM_DATA_W-1:0] stg_data;

  input wire [DRAM_ADDR_W-1:0] dir_base;
  input wire [DRAM_ADDR_W-1:0] ctx_base;
  input wire [DRAM_ADDR_W-1:0] set_base;
  input wire [DRAM_ADDR_W-1:0] stash_base;

  // ---------------------------------------------------------------------------
  // Read requests
  reg rdq_push;
  reg [RDQ_W-1:0] rdq_data;
  wire [RDQ_W-1:0] rdq_head;
  // The ready is not needed: a handler is picked only while two entries are free, which
  // covers the push of the handler picked the cycle before
  /* verilator lint_off UNUSEDSIGNAL */
  wire rdq_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [2:0] rdq_count;
  assign rdq_room = (rdq_count <= 3'd2);

  mw_fifo #(
      .WIDTH(RDQ_W),
      .DEPTH(4),
      .CNT_W(3)
  ) u_rdq (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(rdq_push),
      .wr_ready(rdq_ready),
      .wr_data (rdq_data),
      .rd_valid(mem_rd_valid),
      .rd_ready(mem_rd_ready),
      .rd_data (rdq_head),
      .count   (rdq_count)
  );

  assign mem_rd_addr = rdq_head[RDQ_W-1-:DRAM_ADDR_W];
  assign mem_rd_len  = rdq_head[MEM_TAG_W+:MEM_LEN_W];
  assign mem_rd_tag  = rdq_head[MEM_TAG_W-1:0];

  // Zero extension of handler numbers to a tag, upper bits unused
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MEM_TAG_W+H_W-1:0] act_tag_wide = {{MEM_TAG_W{1'b0}}, act};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [MEM_TAG_W-1:0] act_tag = act_tag_wide[MEM_TAG_W-1:0];

  // Context address of a table flow or of a stash flow; an offset into the stash is below S
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [DRAM_ADDR_W-1:0] context_address;
    input [IX_W-1:0] flow;
    input [IX_W:0] size;
    input [DRAM_ADDR_W-1:0] table_base;
    input [DRAM_ADDR_W-1:0] stash_region;
    reg [IX_W:0] offset;
    begin
      offset = {1'b0, flow} - size;
      if ({1'b0, flow} >= size) begin
        context_address = stash_region + {{(DRAM_ADDR_W - S_W - 7) {1'b0}}, offset[S_W-1:0], 7'd0};
      end else begin
        context_address = table_base + {{(DRAM_ADDR_W - IX_W - 7) {1'b0}}, flow, 7'd0};
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  wire [DRAM_ADDR_W-1:0] dir_addr_a = dir_base + {{(DRAM_ADDR_W - BKT_W - 6) {1'b0}}, act_bucket_a, 6'd0};
  wire [DRAM_ADDR_W-1:0] dir_addr_b = dir_base + {{(DRAM_ADDR_W - BKT_W - 6) {1'b0}}, act_bucket_b, 6'd0};
  wire [DRAM_ADDR_W-1:0] dir_addr_o = dir_base + {{(DRAM_ADDR_W - BKT_W - 6) {1'b0}}, reloc_bucket, 6'd0};
  wire [DRAM_ADDR_W-1:0] ctx_addr = context_address(act_flow, table_size, ctx_base, stash_base);
  wire [DRAM_ADDR_W-1:0] set_addr = set_base + {{(DRAM_ADDR_W - IX_W - 8) {1'b0}}, act_flow, 8'd0};
  wire [MEM_LEN_W-1:0] set_len = {{(MEM_LEN_W - 3) {1'b0}}, act_set_lines - 3'd1};

  always @* begin
    rdq_push = req_dir_a || req_dir_b || req_ctx || req_set || req_dir_o;
    rdq_data = {dir_addr_a, LEN_ONE_BEAT, act_tag};
    if (req_dir_b) begin
      rdq_data = {dir_addr_b, LEN_ONE_BEAT, act_tag};
    end else if (req_ctx) begin
      rdq_data = {ctx_addr, LEN_TWO_BEATS, act_tag};
    end else if (req_set) begin
      rdq_data = {set_addr, set_len, act_tag};
    end else if (req_dir_o) begin
      rdq_data = {dir_addr_o, LEN_ONE_BEAT, act_tag};
    end
  end

  // ---------------------------------------------------------------------------
  // Directory line: matching fingerprints, occupancy and the first free way
  integer i3;
  always @* begin
    line_match = 4'd0;
    line_count = 3'd0;
    line_free  = 2'd0;
    for (i3 = 3; i3 >= 0; i3 = i3 - 1) begin
      if (mem_rdat_data[i3*DIR_WAY_W+DIR_WAY_VALID_LSB]) begin
        line_count = line_count + 3'd1;
        if (mem_rdat_data[i3*DIR_WAY_W+DIR_WAY_FP_LSB+:FP_W] == rsp_fingerprint) begin
          line_match[i3] = 1'b1;
        end
      end else begin
        line_free = i3[1:0];
      end
    end
  end

  // Set lines to read: one per 8 entries
  wire [CX_SET_CNT_W-1:0] rsp_set_count = mem_rdat_data[CX_SET_CNT_LSB-CTX_BEAT_W+:CX_SET_CNT_W];
  assign rsp_set_lines = (rsp_set_count >= 6'd32) ? 3'd4 :
      rsp_set_count[5:3] + {2'd0, (rsp_set_count[2:0] != 3'd0)};

  // ---------------------------------------------------------------------------
  // Key compare, one cycle after the static beat
  reg [KEY_W-1:0] key_check_key;
  reg key_check_valid_bit;

  mw_ram_1r1w #(
      .WIDTH (KEY_W),
      .DEPTH (HANDLERS),
      .ADDR_W(H_W)
  ) u_key_ram (
      .clk    (clk),
      .rd_en  (key_ram_rd || fill_read),
      .rd_addr(key_ram_rd ? rsp : act),
      .rd_data(key_ram_data),
      .wr_en  (key_write),
      .wr_addr(key_write_handler),
      .wr_data(key_write_key)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_check <= 1'b0;
      key_check_handler <= {H_W{1'b0}};
    end else begin
      key_check <= key_ram_rd;
      key_check_handler <= rsp;
    end
  end

  always @(posedge clk) begin
    if (key_ram_rd && rsp_flush) begin
      flush_key <= mem_rdat_data[CX_KEY_LSB+:KEY_W];
    end
  end

  always @(posedge clk) begin
    if (key_ram_rd) begin
      key_check_key <= mem_rdat_data[CX_KEY_LSB+:KEY_W];
      key_check_valid_bit <= mem_rdat_data[CX_VALID_LSB];
    end
  end

  assign key_match = key_check_valid_bit && (key_check_key == key_ram_data);

  // Idle test of a flow's state beat: ticks since its last packet against the idle timeout,
  // or the close timeout after FIN or RST. A flow with held segments is never idle, and a
  // flow that holds segments or set lines never moves.
  wire [15:0] beat_tick = mem_rdat_data[CX_TICK_LSB-CTX_BEAT_W+:CX_TICK_W];
  wire [CX_TCP_STATE_W-1:0] beat_state = mem_rdat_data[CX_TCP_STATE_LSB-CTX_BEAT_W+:CX_TCP_STATE_W];
  wire beat_closed = (beat_state == TCP_FIN) || (beat_state == TCP_RST);
  wire [15:0] beat_age = tick - beat_tick;
  assign beat_idle = !mem_rdat_data[CX_HELD_VALID_LSB-CTX_BEAT_W] &&
      (beat_age >= (beat_closed ? close_timeout : idle_timeout));
  assign beat_movable = !mem_rdat_data[CX_HELD_VALID_LSB-CTX_BEAT_W] &&
      (mem_rdat_data[CX_SET_CNT_LSB-CTX_BEAT_W+:CX_SET_CNT_W] == {CX_SET_CNT_W{1'b0}});

  // ---------------------------------------------------------------------------
  // Set lines to the mw_rul staging buffer and credit return
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stg_valid <= 1'b0;
      stg_handler <= 6'd0;
      stg_line <= 2'd0;
      mem_rdat_free <= 1'b0;
    end else begin
      stg_valid <= rsp_set;
      stg_handler <= mem_rdat_tag;
      stg_line <= rsp_set_line;
      mem_rdat_free <= mem_rdat_valid;
    end
  end

  always @(posedge clk) begin
    if (rsp_set) begin
      stg_data <= mem_rdat_data;
    end
  end

endmodule
