// Formal properties of the packet buffer's release walk and free count, as concurrent SVA

module mw_formal_pbf_chk #(
    parameter int CELLS = 4096
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     init_done,
    input logic                     egr_free_valid,
    input logic                     egr_free_ready,
    input logic [             11:0] egr_free_head,
    input logic [              5:0] egr_free_cells,
    input logic                     hold_free_valid,
    input logic                     hold_free_ready,
    input logic [             11:0] hold_free_head,
    input logic [              5:0] hold_free_cells,
    input logic                     link_wr_en,
    input logic [$clog2(CELLS)-1:0] link_wr_addr,
    input logic [$clog2(CELLS)-1:0] link_wr_data,
    input logic                     head_valid,
    input logic                     pop,
    input logic                     push,
    input logic [$clog2(CELLS)-1:0] push_cell,
    input logic [  $clog2(CELLS):0] free_count
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  localparam int CellW = $clog2(CELLS);

  // Handle bits above the cell index are zero when CELLS is below 4,096
  /* verilator lint_off UNUSEDSIGNAL */
  logic [11:0] heads_unused;
  assign heads_unused = egr_free_head ^ hold_free_head;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [CellW-1:0] link[CELLS];
  logic [CellW:0] free;
  logic [CellW:0] swept;
  logic [5:0] walk_left;
  logic [CellW-1:0] walk_cell;
  logic egr_fire;
  logic hold_fire;

  assign egr_fire  = egr_free_valid && egr_free_ready;
  assign hold_fire = hold_free_valid && hold_free_ready;

  // Links as the writer leaves them
  always_ff @(posedge clk) begin
    if (link_wr_en) link[link_wr_addr] <= link_wr_data;
  end

  // Own walk of each release
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free <= '0;
      swept <= '0;
      walk_left <= '0;
      walk_cell <= '0;
    end else begin
      free <= free + (CellW + 1)'(push) - (CellW + 1)'(pop);
      if (push && !init_done) swept <= swept + 1'b1;
      if (egr_fire || hold_fire) begin
        walk_left <= egr_fire ? egr_free_cells : hold_free_cells;
        walk_cell <= egr_fire ? egr_free_head[CellW-1:0] : hold_free_head[CellW-1:0];
      end else if (push && init_done) begin
        walk_left <= walk_left - 1'b1;
        walk_cell <= link[walk_cell];
      end
    end
  end

  // Rules of the releasing units, assumed by the proofs
  a_fml_egr_cells :
  assert property (egr_free_valid |-> egr_free_cells != '0);
  a_fml_hold_cells :
  assert property (hold_free_valid |-> hold_free_cells != '0);
  a_fml_release_room :
  assert property ((CellW + 1)'(free) + (CellW + 1)'(walk_left) <= (CellW + 1)'(CELLS));

  // Init sweep: every cell once, in order, and no release before its end
  a_fml_sweep_order :
  assert property (push && !init_done |-> (CellW + 1)'(push_cell) == swept);
  a_fml_sweep_done :
  assert property (init_done == (swept == (CellW + 1)'(CELLS)));
  a_fml_sweep_closed :
  assert property (!init_done |-> !egr_fire && !hold_fire);

  a_fml_walk_order :
  assert property (push && init_done |-> walk_left != '0 && push_cell == walk_cell);
  a_fml_walk_rate :
  assert property (init_done && walk_left != '0 |-> push);
  a_fml_release_no_gap :
  assert property (init_done && walk_left <= 6'd1 && (egr_free_valid || hold_free_valid) |->
      egr_fire || hold_fire);
  a_fml_free_count :
  assert property (free_count == free);
  a_fml_head_valid :
  assert property (init_done && free != '0 |-> head_valid);

endmodule

bind mw_pbf_free mw_formal_pbf_chk #(
    .CELLS(CELLS)
) u_formal_pbf_chk (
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
    .pop            (pop),
    .push           (push),
    .push_cell      (push_cell),
    .free_count     (free_count)
);
