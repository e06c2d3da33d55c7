// Proof harness of mw_flw_inflight: a slot with a START in flight is always busy
//
// We follow one slot chosen at random and count its STARTs and FLUSH records taken on
// either port less its DRAIN_PASS messages. Traffic of every other slot is free, even illegal, because it can never touch
// the entry of the followed slot.
module mw_flw_inflight_props #(
    parameter integer SLOTS   = 16,
    parameter integer ENTRIES = 4
) (
    input wire clk,
    input wire rst_n,
    input wire inc_valid,
    input wire [$clog2(SLOTS)-1:0] inc_slot,
    input wire flush_inc_valid,
    input wire [$clog2(SLOTS)-1:0] flush_inc_slot,
    input wire dec_valid,
    input wire [$clog2(SLOTS)-1:0] dec_slot,
    input wire [$clog2(SLOTS)-3:0] query_set,
    input wire [$clog2(SLOTS)-1:0] followed
);

  localparam integer SLOT_W = $clog2(SLOTS);

  wire inc_ready;
  wire flush_inc_ready;
  wire [3:0] busy;
  wire dec_unknown;

  mw_flw_inflight #(
      .SLOTS  (SLOTS),
      .ENTRIES(ENTRIES)
  ) dut (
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

  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @* if (!started) assume (!rst_n);

  // The followed slot never changes
  reg [SLOT_W-1:0] followed_q;
  always @(posedge clk) followed_q <= followed;
  always @* if (started) assume (followed == followed_q);

  wire inc_followed = inc_valid && inc_ready && (inc_slot == followed);
  wire flush_followed = flush_inc_valid && flush_inc_ready && (flush_inc_slot == followed);
  wire dec_followed = dec_valid && (dec_slot == followed);

  // STARTs of the followed slot in flight. A DRAIN_PASS comes only for a START that left
  // in an earlier cycle, and the six-bit count of the table is never exceeded.
  reg [6:0] in_flight;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight <= 7'd0;
    end else begin
      in_flight <= in_flight + inc_followed + flush_followed - dec_followed;
    end
  end

  always @* begin
    if (dec_followed) assume (in_flight != 0);
    if (inc_valid && inc_slot == followed) assume (in_flight < 7'd62);
    if (flush_inc_valid && flush_inc_slot == followed) assume (in_flight < 7'd62);
  end

  always @* begin
    if (started && rst_n) begin
      if (query_set == followed[SLOT_W-1:2]) assert (busy[followed[1:0]] == (in_flight != 0));
      if (dec_followed) assert (!dec_unknown);
      if (inc_valid && inc_slot == followed && in_flight != 0) assert (inc_ready);
      if (flush_inc_valid && flush_inc_slot == followed && in_flight != 0) assert (flush_inc_ready);
    end
  end

  // Lemmas on the table, so that induction closes: the followed slot has exactly one entry
  // while it is in flight, and that entry holds its count
  reg [ENTRIES-1:0] followed_at;
  integer e;
  integer f;

  always @* begin
    for (e = 0; e < ENTRIES; e = e + 1) begin
      followed_at[e] = dut.used[e] && (dut.slot[e] == followed);
    end
  end

  always @* begin
    if (started && rst_n) begin
      assert ((in_flight != 0) == (followed_at != 0));
      assert ((followed_at & (followed_at - 1'b1)) == 0);
      for (f = 0; f < ENTRIES; f = f + 1) begin
        if (followed_at[f]) assert ({1'b0, dut.count[f]} == in_flight);
      end
    end
  end

endmodule
