// Formal properties of the flow cache's in-flight table, as concurrent SVA

// Every slot has its own count of STARTs in flight, so the table is checked for all of them
// each cycle rather than for one followed slot.
module mw_formal_flw_chk #(
    parameter int SLOTS = 8192
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     inc_valid,
    input logic [$clog2(SLOTS)-1:0] inc_slot,
    input logic                     inc_ready,
    input logic                     dec_valid,
    input logic [$clog2(SLOTS)-1:0] dec_slot,
    input logic [$clog2(SLOTS)-3:0] query_set,
    input logic [              3:0] busy,
    input logic                     dec_unknown
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic [6:0] in_flight[SLOTS];
  logic inc_take;

  assign inc_take = inc_valid && inc_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < SLOTS; s++) in_flight[s] <= '0;
    end else if (!(inc_take && dec_valid && inc_slot == dec_slot)) begin
      if (inc_take) in_flight[inc_slot] <= in_flight[inc_slot] + 1'b1;
      if (dec_valid && in_flight[dec_slot] != '0) in_flight[dec_slot] <= in_flight[dec_slot] - 1'b1;
    end
  end

  // Rules of the two sides
  a_fml_pass_in_flight :
  assert property (dec_valid |-> in_flight[dec_slot] != '0);
  a_fml_count_room :
  assert property (inc_valid |-> in_flight[inc_slot] < 7'd63);

  // A slot with a START in flight is busy, and only such a slot
  for (genvar w = 0; w < 4; w++) begin : g_way
    a_fml_busy :
    assert property (busy[w] == (in_flight[{query_set, 2'(w)}] != '0));
  end

  a_fml_pass_known :
  assert property (dec_valid && in_flight[dec_slot] != '0 |-> !dec_unknown);
  a_fml_inc_known :
  assert property (inc_valid && in_flight[inc_slot] != '0 |-> inc_ready);

endmodule

bind mw_flw_inflight mw_formal_flw_chk #(
    .SLOTS(SLOTS)
) u_formal_flw_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .inc_valid  (inc_valid),
    .inc_slot   (inc_slot),
    .inc_ready  (inc_ready),
    .dec_valid  (dec_valid),
    .dec_slot   (dec_slot),
    .query_set  (query_set),
    .busy       (busy),
    .dec_unknown(dec_unknown)
);
