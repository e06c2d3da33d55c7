// Lowest set bit of a 256-bit vector, searched by 16-bit chunks
module mw_hcl_first (
    input  wire [255:0] vec,
    output wire         found,
    output wire [  7:0] index
);

  wire [15:0] chunk_any;
  wire [ 3:0] chunk;
  wire [15:0] chunk_bits;
  wire [ 3:0] position;

  function automatic [3:0] lowest16;
    input [15:0] bits;
    integer i;
    begin
      lowest16 = 4'd0;
      for (i = 15; i >= 0; i = i - 1) begin
        if (bits[i]) begin
          lowest16 = i[3:0];
        end
      end
    end
  endfunction

  genvar c;
  generate
    for (c = 0; c < 16; c = c + 1) begin : g_chunk
      assign chunk_any[c] = |vec[16*c+:16];
    end
  endgenerate

  assign found = |chunk_any;
  assign chunk = lowest16(chunk_any);
  assign chunk_bits = vec[16*chunk+:16];
  assign position = lowest16(chunk_bits);
  assign index = {chunk, position};

endmodule
