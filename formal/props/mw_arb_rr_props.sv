// Proof harness of mw_arb_rr: one-hot grant, no starvation
module mw_arb_rr_props #(
    parameter integer N = 4
) (
    input wire clk,
    input wire rst_n,
    input wire [N-1:0] req,
    input wire advance
);

  wire [N-1:0] grant;

  mw_arb_rr #(
      .N(N)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (req),
      .advance(advance),
      .grant  (grant)
  );

  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @* if (!started) assume (!rst_n);

  // Grants to others while a request waits
  localparam integer PASSED_W = $clog2(N) + 2;

  reg [PASSED_W-1:0] passed[0:N-1];

  genvar i;
  generate
    for (i = 0; i < N; i = i + 1) begin : g_req
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          passed[i] <= {PASSED_W{1'b0}};
        end else if (!req[i] || (advance && grant[i])) begin
          passed[i] <= {PASSED_W{1'b0}};
        end else if (advance && (grant != 0)) begin
          passed[i] <= passed[i] + 1'b1;
        end
      end

      always @* begin
        if (started && rst_n) begin
          assert (passed[i] < N);
        end
      end
    end
  endgenerate

  always @* begin
    if (started && rst_n) begin
      assert ((grant & ~req) == 0);
      assert ((grant & (grant - 1'b1)) == 0);
      assert ((req == 0) || (grant != 0));
    end
  end

endmodule
