// DRAM port read queue and receive-buffer credit of one client
//
// Reads wait in a two-entry queue in arrival order. The head may leave only
// when the client's receive buffer has room for every beat of it, counting
// beats already requested and not yet freed by the client. The credit is
// taken when the read leaves and given back one beat per rdat_free pulse.
module mw_mem_rdq #(
    parameter integer RBUF_BEATS = 64
) (
    clk,
    rst_n,
    rd_valid,
    rd_ready,
    rd_addr,
    rd_len,
    rd_tag,
    rdat_free,
    head_valid,
    head_addr,
    head_len,
    head_tag,
    head_first_line,
    head_last_line,
    issue,
    credit
);

  `include "mw_mem_if.vh"

  localparam integer LINE_SHIFT = 6;
  localparam integer LINE_W = DRAM_ADDR_W - LINE_SHIFT;
  localparam integer BEATS_W = MEM_LEN_W + 1;
  localparam integer CREDIT_BITS = $clog2(RBUF_BEATS + 1) + 1;
  localparam integer CREDIT_W = (CREDIT_BITS > BEATS_W) ? CREDIT_BITS : BEATS_W;
  localparam integer ENTRY_W = DRAM_ADDR_W + MEM_LEN_W + MEM_TAG_W + LINE_W;
  localparam [CREDIT_W-1:0] CREDIT_FULL = RBUF_BEATS[CREDIT_W-1:0];
  localparam [CREDIT_W-1:0] CREDIT_ONE = 1;

  input wire clk;
  input wire rst_n;

  input wire rd_valid;
  output wire rd_ready;
  input wire [DRAM_ADDR_W-1:0] rd_addr;
  input wire [MEM_LEN_W-1:0] rd_len;
  input wire [MEM_TAG_W-1:0] rd_tag;
  input wire rdat_free;

  output wire head_valid;
  output wire [DRAM_ADDR_W-1:0] head_addr;
  output wire [MEM_LEN_W-1:0] head_len;
  output wire [MEM_TAG_W-1:0] head_tag;
  output wire [LINE_W-1:0] head_first_line;
  output wire [LINE_W-1:0] head_last_line;
  input wire issue;
  output reg [CREDIT_W-1:0] credit;

  wire [LINE_W-1:0] mem_rd_last_line = rd_addr[DRAM_ADDR_W-1:LINE_SHIFT] +
      {{(LINE_W - MEM_LEN_W) {1'b0}}, rd_len};
  wire [ENTRY_W-1:0] mem_rd_entry = {mem_rd_last_line, rd_tag, rd_len, rd_addr};
  wire [ENTRY_W-1:0] mem_head_entry;
  wire mem_head_present;
  // Queue depth is seen by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] mem_queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Arrival queue, last line computed on the way in
  mw_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(2),
      .CNT_W(2)
  ) u_queue (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(rd_valid),
      .wr_ready(rd_ready),
      .wr_data (mem_rd_entry),
      .rd_valid(mem_head_present),
      .rd_ready(issue),
      .rd_data (mem_head_entry),
      .count   (mem_queue_count)
  );

  assign head_addr = mem_head_entry[DRAM_ADDR_W-1:0];
  assign head_len = mem_head_entry[DRAM_ADDR_W+:MEM_LEN_W];
  assign head_tag = mem_head_entry[DRAM_ADDR_W+MEM_LEN_W+:MEM_TAG_W];
  assign head_last_line = mem_head_entry[DRAM_ADDR_W+MEM_LEN_W+MEM_TAG_W+:LINE_W];
  assign head_first_line = head_addr[DRAM_ADDR_W-1:LINE_SHIFT];

  // Room check
  wire [ BEATS_W-1:0] mem_head_beats = {1'b0, head_len} + {{MEM_LEN_W{1'b0}}, 1'b1};
  wire [CREDIT_W-1:0] mem_head_need = {{(CREDIT_W - BEATS_W) {1'b0}}, mem_head_beats};

  assign head_valid = mem_head_present && (credit >= mem_head_need);

  // Credit
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit <= CREDIT_FULL;
    end else begin
      credit <= credit - (issue ? mem_head_need : {CREDIT_W{1'b0}}) +
          (rdat_free ? CREDIT_ONE : {CREDIT_W{1'b0}});
    end
  end

endmodule
