// Miter of mutant row 33: the free port and both takes must agree in every cycle after reset
module frag_miter (
    input wire        clk,
    input wire        rst_n,
    input wire        egr_sent_valid,
    input wire [25:0] egr_sent,
    input wire        drop_valid,
    input wire [11:0] drop_handle,
    input wire [ 5:0] drop_cells,
    input wire [ 7:0] drop_tag,
    input wire        free_ready
);

  wire gold_take, gate_take, gold_drop_ready, gate_drop_ready, gold_valid, gate_valid;
  wire [11:0] gold_head, gate_head;
  wire [5:0] gold_cells, gate_cells;
  wire [7:0] gold_tag, gate_tag;

  frag_gold gold (
      .clk(clk), .rst_n(rst_n), .egr_sent_valid(egr_sent_valid), .egr_sent(egr_sent),
      .drop_valid(drop_valid), .drop_handle(drop_handle), .drop_cells(drop_cells),
      .drop_tag(drop_tag), .free_ready(free_ready), .egr_sent_take(gold_take),
      .drop_ready(gold_drop_ready), .free_valid(gold_valid), .free_head(gold_head),
      .free_cells(gold_cells), .free_tag(gold_tag));
  frag_gate gate (
      .clk(clk), .rst_n(rst_n), .egr_sent_valid(egr_sent_valid), .egr_sent(egr_sent),
      .drop_valid(drop_valid), .drop_handle(drop_handle), .drop_cells(drop_cells),
      .drop_tag(drop_tag), .free_ready(free_ready), .egr_sent_take(gate_take),
      .drop_ready(gate_drop_ready), .free_valid(gate_valid), .free_head(gate_head),
      .free_cells(gate_cells), .free_tag(gate_tag));

  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @* if (!started) assume (!rst_n);
  always @* if (started) begin
    assert (gold_take == gate_take);
    assert (gold_drop_ready == gate_drop_ready);
    assert (gold_valid == gate_valid);
    assert (gold_head == gate_head);
    assert (gold_cells == gate_cells);
    assert (gold_tag == gate_tag);
  end

endmodule
