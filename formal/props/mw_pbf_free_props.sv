// Proof harness of mw_pbf_free: no cell handed out twice or lost, frames leave in order
//
// The harness plays the writer, which takes cells from the head of the free list and links
// each to the one before it in its frame, and the two release ports, which give back written
// frames by handle and cell count. It keeps its own copy of the links and walks each release
// itself, one cell a cycle, to check the cells the free list gets back.
module mw_pbf_free_props #(
    parameter integer CELLS = 8
) (
    input wire clk,
    input wire rst_n,
    input wire take_want,
    input wire frame_end,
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

  // Writer
  reg active;
  reg [CELL_W-1:0] frame_head;
  reg [CELL_W-1:0] frame_tail;
  reg [5:0] frame_cells;

  wire pop = take_want && head_valid && init_done;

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
      .link_wr_en     (pop && active),
      .link_wr_addr   (frame_tail),
      .link_wr_data   (head_cell),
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
  wire [CELL_W-1:0] egr_head = egr_free_head[CELL_W-1:0];
  wire [CELL_W-1:0] hold_head = hold_free_head[CELL_W-1:0];

  // Cells handed out, links, and frames written but not released
  reg [CELLS-1:0] owned;
  reg [CELL_W-1:0] link[0:CELLS-1];
  reg [CELLS-1:0] written;
  reg [5:0] written_cells[0:CELLS-1];

  // Release being walked
  reg [5:0] walk_left;
  reg [CELL_W-1:0] walk_cell;

  wire [5:0] cells_now = frame_cells + pop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned <= {CELLS{1'b0}};
      written <= {CELLS{1'b0}};
      active <= 1'b0;
      frame_cells <= 6'd0;
      walk_left <= 6'd0;
    end else begin
      if (pop) owned[head_cell] <= 1'b1;
      if (push && init_done) owned[push_cell] <= 1'b0;

      // A frame starts with a cell and ends at any later cycle
      if (pop) begin
        frame_tail <= head_cell;
        if (!active) frame_head <= head_cell;
        if (active) link[frame_tail] <= head_cell;
      end
      if ((active || pop) && frame_end) begin
        active <= 1'b0;
        frame_cells <= 6'd0;
        written[active?frame_head : head_cell] <= 1'b1;
        written_cells[active?frame_head : head_cell] <= cells_now;
      end else if (pop) begin
        active <= 1'b1;
        frame_cells <= cells_now;
      end

      if (egr_fire) written[egr_head] <= 1'b0;
      if (hold_fire) written[hold_head] <= 1'b0;

      if (egr_fire || hold_fire) begin
        walk_left <= egr_fire ? egr_free_cells : hold_free_cells;
        walk_cell <= egr_fire ? egr_head : hold_head;
      end else if (push && init_done) begin
        walk_left <= walk_left - 1'b1;
        walk_cell <= link[walk_cell];
      end
    end
  end

  // Release rules: a written frame by its handle and cell count

  always @* begin
    if (started) begin
      if (active) assume (frame_cells < 6'd36);
      if (egr_free_valid) begin
        assume (egr_free_head[11:CELL_W] == 0);
        assume (written[egr_head] && egr_free_cells == written_cells[egr_head]);
      end
      if (hold_free_valid) begin
        assume (hold_free_head[11:CELL_W] == 0);
        assume (written[hold_head] && hold_free_cells == written_cells[hold_head]);
      end
      if (egr_free_valid && hold_free_valid) assume (egr_head != hold_head);
    end
  end

  // Cells in use
  reg [CELL_W:0] in_use;
  integer c;

  always @* begin
    in_use = 0;
    for (c = 0; c < CELLS; c = c + 1) in_use = in_use + owned[c];
  end

  always @* begin
    if (started && rst_n) begin
      // never handed out twice
      if (pop) assert (!owned[head_cell]);

      // never lost or released twice
      if (push && init_done) assert (owned[push_cell]);
      if (init_done) assert (free_count + in_use == CELLS);

      // a release gives back its own cells in link order, one a cycle, before the next
      if (push && init_done) assert (walk_left != 0 && push_cell == walk_cell);
      if (init_done && walk_left != 0) assert (push);

      // a cell is handed out whenever one is free
      if (init_done && free_count != 0) assert (head_valid);
    end
  end

  // Reach: a walk gives back three cells and one is handed out again
  reg [2:0] walk_pushes;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_pushes <= 3'd0;
    end else if (push && init_done && walk_pushes != 3'd7) begin
      walk_pushes <= walk_pushes + 1'b1;
    end
  end

  always @* begin
    if (started && rst_n) cover (walk_pushes >= 3'd3 && pop);
  end

endmodule
