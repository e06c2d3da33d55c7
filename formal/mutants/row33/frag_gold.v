// Lines of rtl/vdt/mw_vdt_egress.v around mutant row 33: the free port's choice between sent
// and dropped frames and the hold of a choice not taken. The sent FIFO's head, the drop
// request and the free port's ready are inputs, shared by both sides of the miter.
module frag_gold (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        egr_sent_valid,
    input  wire [25:0] egr_sent,
    input  wire        drop_valid,
    input  wire [11:0] drop_handle,
    input  wire [ 5:0] drop_cells,
    input  wire [ 7:0] drop_tag,
    input  wire        free_ready,
    output wire        egr_sent_take,
    output wire        drop_ready,
    output wire        free_valid,
    output wire [11:0] free_head,
    output wire [ 5:0] free_cells,
    output wire [ 7:0] free_tag
);

  localparam integer HANDLE_W = 12;
  localparam integer CELLS_W = 6;
  localparam integer TAG_W = 8;
  localparam integer REL_W = HANDLE_W + CELLS_W + TAG_W;

  reg  egr_hold;
  reg  egr_hold_drop;
  wire egr_pick_drop = egr_hold ? egr_hold_drop : !egr_sent_valid;
  wire egr_free_fire = free_valid && free_ready;
  assign egr_sent_take = egr_free_fire && !egr_pick_drop;

  assign drop_ready = egr_free_fire && egr_pick_drop;
  assign free_valid = egr_sent_valid || drop_valid;
  assign free_head = egr_pick_drop ? drop_handle : egr_sent[REL_W-1-:HANDLE_W];
  assign free_cells = egr_pick_drop ? drop_cells : egr_sent[TAG_W+:CELLS_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egr_hold <= 1'b0;
      egr_hold_drop <= 1'b0;
    end else begin
      egr_hold <= free_valid && !free_ready;
      egr_hold_drop <= egr_pick_drop;
    end
  end

  assign free_tag = egr_pick_drop ? drop_tag : egr_sent[TAG_W-1:0];

endmodule
