// Two-port RAM wrapper (one read, one write), behavioural model
module mw_ram_1r1w #(
    parameter integer WIDTH  = 32,
    parameter integer DEPTH  = 1024,
    parameter integer ADDR_W = 10
) (
    input  wire              clk,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output reg  [ WIDTH-1:0] rd_data,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  // A read of the address written in the same cycle returns the old data, so callers forward.
  always @(posedge clk) begin
    if (rd_en) begin
      rd_data <= mem[rd_addr];
    end
    if (wr_en) begin
      mem[wr_addr] <= wr_data;
    end
  end

endmodule
