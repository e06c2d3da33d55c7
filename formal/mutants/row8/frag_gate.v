// Equivalence proof of mutant row 8: the same lines with the row 8 fault
module frag_gate (clk, rst_n, mem_wr_valid, mem_wr_ready, mem_wr_is_dir, mem_wr_tag, mem_b_valid, mem_b_tag, sweep_state, dir_done_valid, dir_done_handler, b_wb_valid_out);
  localparam integer H_W = 6;
  localparam [1:0] SW_DONE = 2'd3;
  input wire clk;
  input wire rst_n;
  input wire mem_wr_valid;
  input wire mem_wr_ready;
  input wire mem_wr_is_dir;
  input wire [5:0] mem_wr_tag;
  input wire mem_b_valid;
  input wire [5:0] mem_b_tag;
  input wire [1:0] sweep_state;
  output wire dir_done_valid;
  output wire [H_W-1:0] dir_done_handler;
  output wire b_wb_valid_out;
  // Outstanding writes per tag. A tag carries at most one directory write (its handler) and
  // one write-back (its pending-eviction entry); B responses of one tag return in issue order.
  reg [63:0] out_dir;
  reg [63:0] out_wb;
  reg [63:0] dir_first;
  wire wr_issue = mem_wr_valid && mem_wr_ready && (sweep_state == SW_DONE);
  wire wr_issue_dir = wr_issue && mem_wr_is_dir;
  wire [5:0] wr_issue_tag = mem_wr_tag;
  wire [5:0] b_tag = mem_b_tag;
  wire b_live = mem_b_valid && (sweep_state == SW_DONE);
  wire b_is_dir = out_dir[b_tag] && (!out_wb[b_tag] || dir_first[b_tag]);
  assign dir_done_valid   = b_live && b_is_dir;
  assign dir_done_handler = b_tag[H_W-1:0];
  wire b_wb_valid = b_live && !b_is_dir && out_wb[b_tag];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_wr_is_dir <= 1'b0;
    end else if (dir_write_take) begin
      mem_wr_is_dir <= 1'b1;
    end else if (ev_take) begin
      mem_wr_is_dir <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_dir   <= 64'd0;
      out_wb    <= 64'd0;
      dir_first <= 64'd0;
    end else begin
      if (dir_done_valid) begin
        out_dir[b_tag] <= 1'b0;
      end
      if (b_wb_valid) begin
        out_wb[b_tag] <= 1'b0;
      end
      if (wr_issue_dir) begin
        out_dir[wr_issue_tag] <= 1'b1;
        dir_first[wr_issue_tag] <= !(out_wb[wr_issue_tag]);
      end else if (wr_issue) begin
        out_wb[wr_issue_tag] <= 1'b1;
        dir_first[wr_issue_tag] <= out_dir[wr_issue_tag] && !(dir_done_valid && b_tag == wr_issue_tag);
      end
    end
  end
  assign b_wb_valid_out = b_wb_valid;
endmodule
