// Proof harness of mw_pbf_free's release walk and count, for any links and releases
//
// A release pushes its head, then the cell linked from each cell pushed, one a cycle, as many
// as the release names, and the next release follows with no gap. The harness keeps its own
// copy of the links, written as the link RAM is, and walks each release itself.
module mw_pbf_walk_props #(
    parameter integer CELLS = 8
) (
    input wire clk,
    input wire rst_n,
    input wire pop_want,
    input wire link_wr_en,
    input wire [$clog2(CELLS)-1:0] link_wr_addr,
    input wire [$clog2(CELLS)-1:0] link_wr_data,
    input wire egr_free_valid,
    input wire [11:0] egr_free_head,
    input wire [5:0] egr_free_cells,
    input wire hold_free_valid,
    input wire [11:0] hold_free_head,
    input wire [5:0] hold_free_cells
);

  localparam integer CELL_W = $clog2(CELLS);

  wire init_done;
  wire egr_free_ready;
  wire hold_free_ready;
  wire head_valid;
  wire [CELL_W-1:0] head_cell;
  wire push;
  wire [CELL_W-1:0] push_cell;
  wire [CELL_W:0] free_count;
  wire pop = pop_want && head_valid && init_done;

  mw_pbf_free #(
      .CELLS(CELLS)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_done      (init_done),
      .egr_free_valid (egr_free_valid),
      .egr_free_ready (egr_free_ready),
      .egr_free_head  (egr_free_head),
      .egr_free_cells (egr_free_cells),
      .hold_free_valid(hold_free_valid),
      .hold_free_ready(hold_free_ready),
      .hold_free_head (hold_free_head),
      .hold_free_cells(hold_free_cells),
      .link_wr_en     (link_wr_en),
      .link_wr_addr   (link_wr_addr),
      .link_wr_data   (link_wr_data),
      .head_valid     (head_valid),
      .head_cell      (head_cell),
      .pop            (pop),
      .push           (push),
      .push_cell      (push_cell),
      .free_count     (free_count)
  );

  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @* if (!started) assume (!rst_n);

  wire egr_fire = egr_free_valid && egr_free_ready;
  wire hold_fire = hold_free_valid && hold_free_ready;

  reg [CELL_W-1:0] link[0:CELLS-1];
  reg [CELL_W:0] free;
  reg [CELL_W:0] swept;
  reg [5:0] walk_left;
  reg [CELL_W-1:0] walk_cell;

  always @(posedge clk) begin
    if (link_wr_en) link[link_wr_addr] <= link_wr_data;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free <= 0;
      swept <= 0;
      walk_left <= 6'd0;
    end else begin
      free <= free + push - pop;
      if (push && !init_done) swept <= swept + 1'b1;
      if (egr_fire || hold_fire) begin
        walk_left <= egr_fire ? egr_free_cells : hold_free_cells;
        walk_cell <= egr_fire ? egr_free_head[CELL_W-1:0] : hold_free_head[CELL_W-1:0];
      end else if (push && init_done) begin
        walk_left <= walk_left - 1'b1;
        walk_cell <= link[walk_cell];
      end
    end
  end

  // Clients: a release names 1 to CELLS cells, and the free cells and the cells still to
  // walk never exceed CELLS, because every cell is free or in a frame

  integer c;

  always @* begin
    if (!started) begin
      for (c = 0; c < CELLS; c = c + 1) assume (link[c] == dut.u_link.g_array.mem[c]);
    end else begin
      if (egr_free_valid) begin
        assume (egr_free_head[11:CELL_W] == 0);
        assume (egr_free_cells != 0 && egr_free_cells <= CELLS);
      end
      if (hold_free_valid) begin
        assume (hold_free_head[11:CELL_W] == 0);
        assume (hold_free_cells != 0 && hold_free_cells <= CELLS);
      end
      assume (free + walk_left <= CELLS);
    end
  end

  always @* begin
    if (started && rst_n) begin
      // every release is walked in link order, one cell a cycle, before the next
      if (push && init_done) assert (walk_left != 0 && push_cell == walk_cell);
      if (init_done && walk_left != 0) assert (push);

      // a waiting release is taken in the cycle the walk pushes its last cell
      if (init_done && walk_left <= 1 && (egr_free_valid || hold_free_valid)) begin
        assert (egr_fire || hold_fire);
      end

      // the init sweep pushes every cell once, in order, and nothing is taken before its end
      if (push && !init_done) assert ({1'b0, push_cell} == swept);
      assert (init_done == (swept == CELLS));
      if (!init_done) assert (!egr_fire && !hold_fire);

      // the count follows pushes and pops, and the head is valid whenever a cell is free
      assert ({1'b0, free_count} == free);
      if (init_done && free != 0) assert (head_valid);
    end
  end

  // Lemmas for induction: the link RAM holds the harness links, and the walk registers
  // follow the harness walk
  always @* begin
    if (started && rst_n) begin
      for (c = 0; c < CELLS; c = c + 1) assert (link[c] == dut.u_link.g_array.mem[c]);
      if (init_done) assert ({1'b0, walk_left} == {1'b0, dut.pbf_walk_left});
      if (init_done && walk_left != 0) assert (dut.pbf_walk_now == walk_cell);
    end
  end

endmodule
