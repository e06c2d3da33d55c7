// Formal properties of the flow cache's in-flight table, as concurrent SVA

// Every slot has its own count of STARTs and FLUSH records in flight, so the table is checked for all of them
// each cycle rather than for one followed slot.
module mw_formal_flw_chk #(
    parameter int SLOTS = 8192
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     inc_valid,
    input logic [$clog2(SLOTS)-1:0] inc_slot,
    input logic                     inc_ready,
    input logic                     flush_inc_valid,
    input logic [$clog2(SLOTS)-1:0] flush_inc_slot,
    input logic                     flush_inc_ready,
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
  logic flush_take;

  assign inc_take   = inc_valid && inc_ready;
  assign flush_take = flush_inc_valid && flush_inc_ready;

  logic dec_take;
  assign dec_take = dec_valid && in_flight[dec_slot] != '0;

  function automatic logic [6:0] delta(input logic [$clog2(SLOTS)-1:0] s);
    return 7'(inc_take && inc_slot == s) + 7'(flush_take && flush_inc_slot == s) -
        7'(dec_take && dec_slot == s);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < SLOTS; s++) in_flight[s] <= '0;
    end else begin
      // Writes that name one slot all write the same sum
      if (dec_take) in_flight[dec_slot] <= in_flight[dec_slot] + delta(dec_slot);
      if (flush_take)
        in_flight[flush_inc_slot] <= in_flight[flush_inc_slot] + delta(flush_inc_slot);
      if (inc_take) in_flight[inc_slot] <= in_flight[inc_slot] + delta(inc_slot);
    end
  end

  // Rules of the two sides
  a_fml_pass_in_flight :
  assert property (dec_valid |-> in_flight[dec_slot] != '0);
  a_fml_count_room :
  assert property (inc_valid |-> in_flight[inc_slot] < 7'd62);
  a_fml_flush_count_room :
  assert property (flush_inc_valid |-> in_flight[flush_inc_slot] < 7'd62);

  // A slot with a START in flight is busy, and only such a slot
  for (genvar w = 0; w < 4; w++) begin : g_way
    a_fml_busy :
    assert property (busy[w] == (in_flight[{query_set, 2'(w)}] != '0));
  end

  a_fml_pass_known :
  assert property (dec_valid && in_flight[dec_slot] != '0 |-> !dec_unknown);
  a_fml_inc_known :
  assert property (inc_valid && in_flight[inc_slot] != '0 |-> inc_ready);
  a_fml_flush_inc_known :
  assert property (flush_inc_valid && in_flight[flush_inc_slot] != '0 |-> flush_inc_ready);

endmodule

bind mw_flw_inflight mw_formal_flw_chk #(
    .SLOTS(SLOTS)
) u_formal_flw_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .inc_valid      (inc_valid),
    .inc_slot       (inc_slot),
    .inc_ready      (inc_ready),
    .flush_inc_valid(flush_inc_valid),
    .flush_inc_slot (flush_inc_slot),
    .flush_inc_ready(flush_inc_ready),
    .dec_valid      (dec_valid),
    .dec_slot       (dec_slot),
    .query_set      (query_set),
    .busy           (busy),
    .dec_unknown    (dec_unknown)
);
