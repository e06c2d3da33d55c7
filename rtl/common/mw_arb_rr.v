// Round-robin arbiter with a one-hot combinational grant
module mw_arb_rr #(
    parameter integer N = 4
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [N-1:0] req,
    input  wire         advance,
    output wire [N-1:0] grant
);

  localparam [N-1:0] ONE = 1;

  // Requests at or above the pointer win first
  reg  [N-1:0] priority_mask;

  wire [N-1:0] masked_req = req & priority_mask;
  wire [N-1:0] masked_grant = masked_req & ~(masked_req - ONE);
  wire [N-1:0] plain_grant = req & ~(req - ONE);

  assign grant = (masked_req != {N{1'b0}}) ? masked_grant : plain_grant;

  // Move the pointer past the winner
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      priority_mask <= {N{1'b1}};
    end else if (advance && (grant != {N{1'b0}})) begin
      priority_mask <= ~(grant | (grant - ONE));
    end
  end

endmodule
