// Held-flow index allocator: fresh indices first, then returned ones
//
// No sweep is needed after reset: indices at or above the fresh counter
// have never been given out. The offer is taken by the caller at START and
// consumed at the packet's good END, so the caller latches which source the
// offer came from, and a return in between cannot change it.
module mw_tro_alloc #(
    parameter integer FLOWS   = 16384,
    parameter integer INDEX_W = 14
) (
    input  wire               clk,
    input  wire               rst_n,
    output wire               offer_valid,
    output wire [INDEX_W-1:0] offer_index,
    output wire               offer_fresh,
    output wire [  INDEX_W:0] fresh,
    input  wire               take,
    input  wire               take_fresh,
    input  wire               give_valid,
    input  wire [INDEX_W-1:0] give_index
);

  localparam integer RAM_ADDR_W = (FLOWS > 1) ? $clog2(FLOWS) : 1;

  reg [INDEX_W:0] alloc_fresh;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_fresh <= {(INDEX_W + 1) {1'b0}};
    end else if (take && take_fresh) begin
      alloc_fresh <= alloc_fresh + 1'b1;
    end
  end

  wire ret_valid;
  wire [INDEX_W-1:0] ret_index;
  wire [INDEX_W:0] ret_count;
  /* verilator lint_off UNUSEDSIGNAL */
  wire ret_room;
  /* verilator lint_on UNUSEDSIGNAL */

  // Every returned index was given out once, so the queue never overflows
  mw_fifo_ram #(
      .WIDTH (INDEX_W),
      .DEPTH (FLOWS),
      .ADDR_W(RAM_ADDR_W),
      .CNT_W (INDEX_W + 1)
  ) u_returned (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(give_valid),
      .wr_ready(ret_room),
      .wr_data (give_index),
      .rd_valid(ret_valid),
      .rd_ready(take && !take_fresh),
      .rd_data (ret_index),
      .count   (ret_count)
  );

  wire fresh_left = (alloc_fresh < FLOWS[INDEX_W:0]);

  assign offer_fresh = fresh_left;
  assign fresh = alloc_fresh;
  assign offer_valid = fresh_left || ret_valid;
  assign offer_index = fresh_left ? alloc_fresh[INDEX_W-1:0] : ret_index;

  /* verilator lint_off UNUSEDSIGNAL */
  wire alloc_unused = &{1'b0, ret_count};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
