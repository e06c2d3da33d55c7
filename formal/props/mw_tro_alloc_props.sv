// Proof harness of mw_tro_alloc: a held-flow index is never owned by two flows, and never lost
module mw_tro_alloc_props #(
    parameter integer FLOWS   = 4,
    parameter integer INDEX_W = 2
) (
    input wire clk,
    input wire rst_n,
    input wire take,
    input wire give_valid,
    input wire [INDEX_W-1:0] give_index
);

  wire offer_valid;
  wire [INDEX_W-1:0] offer_index;
  wire offer_fresh;
  wire [INDEX_W:0] fresh;

  mw_tro_alloc #(
      .FLOWS  (FLOWS),
      .INDEX_W(INDEX_W)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .offer_valid(offer_valid),
      .offer_index(offer_index),
      .offer_fresh(offer_fresh),
      .fresh      (fresh),
      .take       (take),
      .take_fresh (offer_fresh),
      .give_valid (give_valid),
      .give_index (give_index)
  );

  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @* if (!started) assume (!rst_n);

  // Indices owned by flows
  reg [FLOWS-1:0] owned;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned <= {FLOWS{1'b0}};
    end else begin
      if (take) owned[offer_index] <= 1'b1;
      if (give_valid) owned[give_index] <= 1'b0;
    end
  end

  // mw_tro takes only an offer, and gives back only an index a flow owns, one a cycle and
  // not the one it takes
  always @* begin
    if (started) begin
      if (take) assume (offer_valid);
      if (give_valid) assume (owned[give_index]);
      if (take && give_valid) assume (give_index != offer_index);
    end
  end

  reg [INDEX_W+1:0] in_use;
  integer f;

  always @* begin
    in_use = 0;
    for (f = 0; f < FLOWS; f = f + 1) in_use = in_use + owned[f];
  end

  always @* begin
    if (started && rst_n) begin
      // never given to two flows
      if (take) assert (!owned[offer_index]);

      // never lost: fresh, returned and owned indices add up, and one is offered while any
      // is not owned
      assert ((FLOWS - fresh) + dut.ret_count + in_use == FLOWS);
      if (in_use < FLOWS) assert (offer_valid);
    end
  end

endmodule
