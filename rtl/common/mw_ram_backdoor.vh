// Simulation-only read port of a RAM wrapper's plain array, for the top-level testbench

import "DPI-C" context function void mw_ram_register(
  input int width,
  input int depth
);
export "DPI-C" function mw_ram_peek;

function automatic int mw_ram_peek(input int address, input int word);
  reg [WIDTH+31:0] padded;
  padded = {32'd0, mem[address]};
  mw_ram_peek = padded[32*word+:32];
endfunction

initial mw_ram_register(WIDTH, DEPTH);
