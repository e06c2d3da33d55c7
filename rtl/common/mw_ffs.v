// Lowest-set-bit priority encoder
module mw_ffs #(
    parameter integer N     = 32,
    parameter integer IDX_W = 5
) (
    input  wire [    N-1:0] vec,
    output wire             found,
    output reg  [IDX_W-1:0] index
);

  integer i;

  assign found = (vec != {N{1'b0}});

  // Scan down so the lowest set bit is assigned last
  always @* begin
    index = {IDX_W{1'b0}};
    for (i = N - 1; i >= 0; i = i - 1) begin
      if (vec[i]) begin
        index = i[IDX_W-1:0];
      end
    end
  end

endmodule
