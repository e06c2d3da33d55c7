// Parallel CRC-32 over one data word
module mw_crc #(
    parameter integer        DATA_W = 64,
    parameter         [31:0] POLY   = 32'h04C11DB7,
    parameter         [31:0] INIT   = 32'hFFFFFFFF
) (
    input  wire [DATA_W-1:0] data_in,
    output reg  [      31:0] crc_out
);

  // MSB first from data_in[DATA_W-1], no reflection and no final XOR.
  integer i;
  reg     feedback;

  always @* begin
    crc_out = INIT;
    for (i = DATA_W - 1; i >= 0; i = i - 1) begin
      feedback = crc_out[31] ^ data_in[i];
      crc_out  = {crc_out[30:0], 1'b0} ^ ({32{feedback}} & POLY);
    end
  end

endmodule
