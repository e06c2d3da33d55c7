// Held-flow table and the hold timeout scan
//
// Each held-flow index has an entry with its flow, the tick of its first hold
// and its rule group. The scan reads one entry a cycle, in the background,
// over the indices given out so far, and asks mw_flw for a FLUSH of a flow
// whose first hold is older than the timeout. One flush is outstanding at a
// time, and the scan waits until mw_tro has taken its FLUSH record. The index
// of the request goes with it, and stays owned while nothing rewrites its entry.
module mw_tro_scan #(
    parameter integer FLOWS   = 16384,
    parameter integer INDEX_W = 14
) (
    clk,
    rst_n,
    wr_en,
    wr_index,
    wr_valid,
    wr_flow,
    wr_group,
    tick,
    hold_timeout,
    fresh,
    flush_valid,
    flush_ready,
    flush_flow,
    flush_kind,
    pend_valid,
    pend_flow,
    pend_group,
    pend_index,
    pend_owned,
    pend_none,
    mark_none,
    pend_done
);
  `include "mw_stream.vh"

  localparam integer ENTRY_W = 2 + REC_FLOW_W + 16 + GROUP_W;
  localparam integer RAM_ADDR_W = (FLOWS > 1) ? $clog2(FLOWS) : 1;

  input wire clk;
  input wire rst_n;
  input wire wr_en;
  input wire [INDEX_W-1:0] wr_index;
  input wire wr_valid;
  input wire [REC_FLOW_W-1:0] wr_flow;
  input wire [GROUP_W-1:0] wr_group;
  input wire [15:0] tick;
  input wire [15:0] hold_timeout;
  input wire [INDEX_W:0] fresh;
  output wire flush_valid;
  input wire flush_ready;
  output wire [REC_FLOW_W-1:0] flush_flow;
  output wire [FL_KIND_W-1:0] flush_kind;
  output reg pend_valid;
  output reg [REC_FLOW_W-1:0] pend_flow;
  output reg [GROUP_W-1:0] pend_group;
  output reg [INDEX_W-1:0] pend_index;
  output reg pend_owned;
  output reg pend_none;
  input wire mark_none;
  input wire pend_done;

  // Table. A FLUSH answered FLW_NONE for the first time marks its entry, so
  // that a DRAM error at one FLUSH does not throw the held frames away.
  reg scan_rd;
  reg [INDEX_W-1:0] scan_index;
  wire [ENTRY_W-1:0] scan_entry;
  reg [15:0] pend_tick;
  wire table_wr = wr_en || mark_none;
  wire [INDEX_W-1:0] table_index = mark_none ? pend_index : wr_index;
  wire [ENTRY_W-1:0] table_data = mark_none ? {2'b11, pend_flow, pend_tick, pend_group} :
      {wr_valid, 1'b0, wr_flow, tick, wr_group};

  mw_ram_1r1w #(
      .WIDTH (ENTRY_W),
      .DEPTH (FLOWS),
      .ADDR_W(RAM_ADDR_W)
  ) u_table (
      .clk    (clk),
      .rd_en  (scan_rd),
      .rd_addr(scan_index[RAM_ADDR_W-1:0]),
      .rd_data(scan_entry),
      .wr_en  (table_wr),
      .wr_addr(table_index[RAM_ADDR_W-1:0]),
      .wr_data(table_data)
  );

  wire entry_valid = scan_entry[ENTRY_W-1];
  wire entry_none = scan_entry[ENTRY_W-2];
  wire [REC_FLOW_W-1:0] entry_flow = scan_entry[16+GROUP_W+:REC_FLOW_W];
  wire [15:0] entry_tick = scan_entry[GROUP_W+:16];
  wire [GROUP_W-1:0] entry_group = scan_entry[GROUP_W-1:0];
  wire [15:0] entry_age = tick - entry_tick;

  // Walk: one read a cycle, looked at in the next. A timeout of 0 stops the
  // scan. A write to the entry being read may be missed until the next round,
  // which only delays a flush or asks for one that finds nothing held.
  reg scan_look;
  reg [INDEX_W-1:0] look_index;
  reg look_written;
  reg flush_req;
  wire scan_on = (hold_timeout != 16'd0) && (fresh != {(INDEX_W + 1) {1'b0}});
  wire scan_hit = scan_look && !pend_valid && entry_valid && (entry_age > hold_timeout);
  wire [INDEX_W:0] scan_next = {1'b0, scan_index} + 1'b1;

  // A write to the entry between its read and the answer to its flush means
  // the entry no longer describes the request
  wire look_dirty = look_written || (table_wr && (table_index == look_index));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_rd <= 1'b0;
      scan_look <= 1'b0;
      scan_index <= {INDEX_W{1'b0}};
      look_index <= {INDEX_W{1'b0}};
      look_written <= 1'b0;
      flush_req <= 1'b0;
      pend_valid <= 1'b0;
      pend_flow <= {REC_FLOW_W{1'b0}};
      pend_group <= {GROUP_W{1'b0}};
      pend_index <= {INDEX_W{1'b0}};
      pend_owned <= 1'b0;
      pend_none <= 1'b0;
      pend_tick <= 16'd0;
    end else begin
      scan_look <= scan_rd;
      scan_rd <= scan_on && !pend_valid && !scan_hit;
      look_index <= scan_index;
      look_written <= table_wr && (table_index == scan_index);
      if (scan_rd) begin
        scan_index <= (scan_next >= fresh) ? {INDEX_W{1'b0}} : scan_next[INDEX_W-1:0];
      end
      if (scan_hit) begin
        flush_req  <= 1'b1;
        pend_valid <= 1'b1;
        pend_flow  <= entry_flow;
        pend_group <= entry_group;
        pend_index <= look_index;
        pend_owned <= !look_dirty;
        pend_none  <= entry_none;
        pend_tick  <= entry_tick;
      end else if (pend_done) begin
        pend_valid <= 1'b0;
      end
      if (pend_valid && table_wr && (table_index == pend_index)) begin
        pend_owned <= 1'b0;
      end
      if (flush_req && flush_ready) begin
        flush_req <= 1'b0;
      end
    end
  end

  assign flush_valid = flush_req;
  assign flush_flow  = pend_flow;
  assign flush_kind  = FLUSH_HOLD_TIMEOUT;

  // Index bits above a reduced table
  /* verilator lint_off UNUSEDSIGNAL */
  wire scan_unused = &{1'b0, wr_index};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
