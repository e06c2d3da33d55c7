// Handshake checkers for the common FIFOs and skid buffer

// One file holds the checkers of all common blocks.
/* verilator lint_off DECLFILENAME */

module mw_fifo_chk #(
    parameter int DEPTH = 4,
    parameter int CNT_W = 3,
    parameter int WIDTH = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             wr_valid,
    input logic             wr_ready,
    input logic             rd_valid,
    input logic             rd_ready,
    input logic [WIDTH-1:0] rd_data,
    input logic [CNT_W-1:0] count
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  localparam logic [CNT_W-1:0] CountFull = CNT_W'(DEPTH);

  logic push;
  logic pop;

  assign push = wr_valid && wr_ready;
  assign pop  = rd_valid && rd_ready;

  // Occupancy bounds
  a_count_max :
  assert property (count <= CountFull);
  a_full_no_push :
  assert property (count == CountFull |-> !wr_ready);
  a_ready_not_full :
  assert property (count != CountFull && $past(rst_n) |-> wr_ready);
  a_empty_no_pop :
  assert property (count == '0 |-> !rd_valid);

  // Count follows the handshakes
  a_count_up :
  assert property (push && !pop |=> count == $past(count) + 1'b1);
  a_count_down :
  assert property (pop && !push |=> count == $past(count) - 1'b1);
  a_count_hold :
  assert property (push == pop |=> count == $past(count));

  // Head entry held while stalled
  a_head_stable :
  assert property (rd_valid && !rd_ready |=> rd_valid && rd_data == $past(rd_data));

endmodule

module mw_fifo_ram_chk #(
    parameter int CNT_W = 3
) (
    input logic             clk,
    input logic             rst_n,
    input logic [CNT_W-1:0] count,
    input logic [CNT_W-1:0] ram_count,
    input logic             ram_pending,
    input logic [      1:0] buffer_count
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Every entry is in the RAM, in flight or in the output buffer
  a_entries_add_up :
  assert property (count == ram_count + CNT_W'(ram_pending) + CNT_W'(buffer_count));
  a_buffer_room :
  assert property ({1'b0, buffer_count} + {2'b0, ram_pending} <= 3'd2);

endmodule

module mw_skid_chk #(
    parameter int WIDTH = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic             skid_valid
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Empty slice accepts once out of reset, and the skid entry sits behind a stalled output
  a_empty_ready :
  assert property (!out_valid && $past(rst_n) |-> in_ready);
  a_skid_behind_output :
  assert property (skid_valid |-> out_valid && !in_ready);

  // Output held while stalled
  a_out_stable :
  assert property (out_valid && !out_ready |=> out_valid && out_data == $past(out_data));

  // A stalled output with a new input fills the skid entry
  a_skid_fill :
  assert property (out_valid && !out_ready && in_valid && in_ready |=> skid_valid);

endmodule

bind mw_fifo mw_fifo_chk #(
    .DEPTH(DEPTH),
    .CNT_W(CNT_W),
    .WIDTH(WIDTH)
) u_fifo_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .wr_valid(wr_valid),
    .wr_ready(wr_ready),
    .rd_valid(rd_valid),
    .rd_ready(rd_ready),
    .rd_data (rd_data),
    .count   (count)
);

bind mw_fifo_ram mw_fifo_chk #(
    .DEPTH(DEPTH),
    .CNT_W(CNT_W),
    .WIDTH(WIDTH)
) u_fifo_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .wr_valid(wr_valid),
    .wr_ready(wr_ready),
    .rd_valid(rd_valid),
    .rd_ready(rd_ready),
    .rd_data (rd_data),
    .count   (count)
);

bind mw_fifo_ram mw_fifo_ram_chk #(
    .CNT_W(CNT_W)
) u_fifo_ram_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .count       (count),
    .ram_count   (ram_count),
    .ram_pending (ram_pending),
    .buffer_count(buffer_count)
);

bind mw_skid mw_skid_chk #(
    .WIDTH(WIDTH)
) u_skid_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (in_valid),
    .in_ready  (in_ready),
    .out_valid (out_valid),
    .out_ready (out_ready),
    .out_data  (out_data),
    .skid_valid(skid_valid)
);
