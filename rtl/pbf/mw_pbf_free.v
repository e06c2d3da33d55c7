// Packet buffer free list, link RAM and frame release
//
// After reset every cell index is pushed into the free list, one a cycle. A
// released frame is walked through the link RAM one cell a cycle: the cell
// read from the link RAM in one cycle is pushed and used as the next read
// address in the following one. A new release is taken in the cycle the
// previous walk pushes its last cell, so back-to-back releases have no gap.
module mw_pbf_free #(
    parameter integer CELLS = 4096
) (
    clk,
    rst_n,
    init_done,
    egr_free_valid,
    egr_free_ready,
    egr_free_head,
    egr_free_cells,
    hold_free_valid,
    hold_free_ready,
    hold_free_head,
    hold_free_cells,
    link_wr_en,
    link_wr_addr,
    link_wr_data,
    head_valid,
    head_cell,
    pop,
    push,
    push_cell,
    free_count
);

  `include "mw_stream.vh"

  localparam integer CELL_W = $clog2(CELLS);
  localparam integer COUNT_W = CELL_W + 1;
  localparam integer CELLS_LAST = CELLS - 1;
  localparam [CELL_W-1:0] CELL_LAST = CELLS_LAST[CELL_W-1:0];
  localparam [CELL_W-1:0] CELL_ONE = 1;
  localparam [CELLS_W-1:0] LEFT_ONE = 1;

  input wire clk;
  input wire rst_n;
  output reg init_done;

  input wire egr_free_valid;
  output wire egr_free_ready;
  input wire [HANDLE_W-1:0] egr_free_head;
  input wire [CELLS_W-1:0] egr_free_cells;
  input wire hold_free_valid;
  output wire hold_free_ready;
  input wire [HANDLE_W-1:0] hold_free_head;
  input wire [CELLS_W-1:0] hold_free_cells;

  input wire link_wr_en;
  input wire [CELL_W-1:0] link_wr_addr;
  input wire [CELL_W-1:0] link_wr_data;

  output wire head_valid;
  output wire [CELL_W-1:0] head_cell;
  input wire pop;
  output wire push;
  output wire [CELL_W-1:0] push_cell;
  output wire [COUNT_W-1:0] free_count;

  reg [CELL_W-1:0] pbf_init_cell;
  reg [CELLS_W-1:0] pbf_walk_left;
  reg [CELL_W-1:0] pbf_walk_cell;
  reg pbf_walk_linked;
  wire [CELL_W-1:0] pbf_link_rd_data;
  wire pbf_list_ready;

  // Cell of the walk this cycle
  wire pbf_walking = (pbf_walk_left != {CELLS_W{1'b0}});
  wire [CELL_W-1:0] pbf_walk_now = pbf_walk_linked ? pbf_link_rd_data : pbf_walk_cell;
  wire pbf_walk_more = (pbf_walk_left > LEFT_ONE);

  // Release arbitration
  wire [1:0] pbf_release_grant;
  wire pbf_release_take = init_done && !pbf_walk_more;
  wire [1:0] pbf_release_fire = pbf_release_grant & {2{pbf_release_take}};

  mw_arb_rr #(
      .N(2)
  ) u_release_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    ({hold_free_valid, egr_free_valid}),
      .advance(pbf_release_take),
      .grant  (pbf_release_grant)
  );

  assign egr_free_ready  = pbf_release_fire[0];
  assign hold_free_ready = pbf_release_fire[1];

  // Handle bits above the cell index are zero when CELLS is below 4,096
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HANDLE_W-1:0] pbf_release_head = pbf_release_grant[1] ? hold_free_head : egr_free_head;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CELLS_W-1:0] pbf_release_cells = pbf_release_grant[1] ? hold_free_cells : egr_free_cells;

  // Init sweep and walk
  wire pbf_init_push = !init_done && pbf_list_ready;

  assign push = pbf_init_push || (init_done && pbf_walking);
  assign push_cell = init_done ? pbf_walk_now : pbf_init_cell;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done <= 1'b0;
      pbf_init_cell <= {CELL_W{1'b0}};
    end else if (pbf_init_push) begin
      pbf_init_cell <= pbf_init_cell + CELL_ONE;
      if (pbf_init_cell == CELL_LAST) begin
        init_done <= 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pbf_walk_left   <= {CELLS_W{1'b0}};
      pbf_walk_cell   <= {CELL_W{1'b0}};
      pbf_walk_linked <= 1'b0;
    end else if (|pbf_release_fire) begin
      pbf_walk_left   <= pbf_release_cells;
      pbf_walk_cell   <= pbf_release_head[CELL_W-1:0];
      pbf_walk_linked <= 1'b0;
    end else if (pbf_walking) begin
      pbf_walk_left   <= pbf_walk_left - LEFT_ONE;
      pbf_walk_linked <= 1'b1;
    end
  end

  // Links, written when a frame takes its next cell
  mw_ram_1r1w #(
      .WIDTH (CELL_W),
      .DEPTH (CELLS),
      .ADDR_W(CELL_W)
  ) u_link (
      .clk    (clk),
      .rd_en  (pbf_walk_more),
      .rd_addr(pbf_walk_now),
      .rd_data(pbf_link_rd_data),
      .wr_en  (link_wr_en),
      .wr_addr(link_wr_addr),
      .wr_data(link_wr_data)
  );

  // Free list
  mw_fifo_ram #(
      .WIDTH (CELL_W),
      .DEPTH (CELLS),
      .ADDR_W(CELL_W),
      .CNT_W (COUNT_W)
  ) u_list (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(push),
      .wr_ready(pbf_list_ready),
      .wr_data (push_cell),
      .rd_valid(head_valid),
      .rd_ready(pop),
      .rd_data (head_cell),
      .count   (free_count)
  );

endmodule
