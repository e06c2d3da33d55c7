// Miter of mutant row 22: mw_flw's view must agree in every cycle after reset
module frag_miter (
    input wire       clk,
    input wire       rst_n,
    input wire       fill_write,
    input wire [5:0] fill_count,
    input wire [7:0] s2_tag,
    input wire       fill_sent,
    input wire [5:0] fill_sent_handler,
    input wire       fill_has_set
);

  wire gold_valid, gate_valid;
  wire [63:0] gold_busy, gate_busy;

  frag_gold gold (
      .clk(clk), .rst_n(rst_n), .fill_write(fill_write), .fill_count(fill_count),
      .s2_tag(s2_tag), .fill_sent(fill_sent), .fill_sent_handler(fill_sent_handler),
      .fill_has_set(fill_has_set), .stage_done_valid(gold_valid), .stage_busy(gold_busy));
  frag_gate gate (
      .clk(clk), .rst_n(rst_n), .fill_write(fill_write), .fill_count(fill_count),
      .s2_tag(s2_tag), .fill_sent(fill_sent), .fill_sent_handler(fill_sent_handler),
      .fill_has_set(fill_has_set), .stage_done_valid(gate_valid), .stage_busy(gate_busy));

  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @* if (!started) assume (!rst_n);
  always @* if (started) begin
    assert (gold_valid == gate_valid);
    assert (gold_busy == gate_busy);
  end

endmodule
