// Miter of mutant row 15: outputs must agree in every cycle after reset
module frag_miter #(
    parameter integer REPLICAS = 8
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  item_valid,
    input wire [           2:0] out_count,
    input wire [          95:0] h_mask,
    input wire [3*REPLICAS-1:0] b_all_set
);

  wire gold_credit, gate_credit, gold_push, gate_push;
  wire [95:0] gold_hits, gate_hits;

  frag_gold #(.REPLICAS(REPLICAS)) gold (
      .clk(clk), .rst_n(rst_n), .item_valid(item_valid), .out_count(out_count),
      .h_mask(h_mask), .b_all_set(b_all_set), .item_credit(gold_credit),
      .push_valid(gold_push), .push_hits(gold_hits));
  frag_gate #(.REPLICAS(REPLICAS)) gate (
      .clk(clk), .rst_n(rst_n), .item_valid(item_valid), .out_count(out_count),
      .h_mask(h_mask), .b_all_set(b_all_set), .item_credit(gate_credit),
      .push_valid(gate_push), .push_hits(gate_hits));

  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @* if (!started) assume (!rst_n);
  always @* if (started) begin
    assert (gold_credit == gate_credit);
    assert (gold_push == gate_push);
    assert (gold_hits == gate_hits);
  end

endmodule
