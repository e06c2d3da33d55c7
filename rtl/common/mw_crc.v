// CRC-32 over one data word in matrix form, one balanced XOR tree per output bit
//
// The CRC is linear, so every output bit is the XOR of a fixed set of input bits
// and a constant from the initial value. We work out those sets at elaboration and
// reduce each one with a single XOR operator. The bit-serial loop gives the same
// value but synthesizes as a chain about as deep as the input is wide.
module mw_crc #(
    parameter integer        DATA_W = 64,
    parameter         [31:0] POLY   = 32'h04C11DB7,
    parameter         [31:0] INIT   = 32'hFFFFFFFF
) (
    input  wire [DATA_W-1:0] data_in,
    output wire [      31:0] crc_out
);

  // MSB first from data_in[DATA_W-1], no reflection and no final XOR.

  // One shift of the state with a zero input bit
  function [31:0] zero_step;
    input [31:0] state;
    begin
      zero_step = {state[30:0], 1'b0} ^ (state[31] ? POLY : 32'd0);
    end
  endfunction

  // Column i is what input bit i adds to the result. Bit 0 goes in last, so its
  // column is the polynomial itself, and each higher bit takes one more shift.
  function [DATA_W*32-1:0] crc_columns;
    input integer unused;
    integer i;
    reg [31:0] column;
    begin
      column = POLY;
      for (i = 0; i < DATA_W; i = i + 1) begin
        crc_columns[i*32+:32] = column;
        column = zero_step(column);
      end
    end
  endfunction

  // The initial value after every input bit has been shifted through
  function [31:0] crc_init_term;
    input integer unused;
    integer i;
    reg [31:0] state;
    begin
      state = INIT;
      for (i = 0; i < DATA_W; i = i + 1) begin
        state = zero_step(state);
      end
      crc_init_term = state;
    end
  endfunction

  localparam [DATA_W*32-1:0] COLUMNS = crc_columns(0);
  localparam [31:0] INIT_TERM = crc_init_term(0);

  genvar j;
  genvar i;
  generate
    for (j = 0; j < 32; j = j + 1) begin : g_bit
      wire [DATA_W-1:0] mask;
      for (i = 0; i < DATA_W; i = i + 1) begin : g_tap
        assign mask[i] = COLUMNS[i*32+j];
      end
      assign crc_out[j] = (^(data_in & mask)) ^ INIT_TERM[j];
    end
  endgenerate

endmodule
