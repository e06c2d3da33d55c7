// Merge of two header lists, the high list's IDs all above the low list's
module mw_hcl_merge (
    input wire clk,

    input wire [16*12-1:0] low_ids,
    input wire [      4:0] low_count,
    input wire             low_overflow,
    input wire [16*12-1:0] high_ids,
    input wire [      4:0] high_count,
    input wire             high_overflow,

    output reg [16*12-1:0] ids,
    output reg [      4:0] count,
    output reg             overflow
);

  localparam integer LIST_N = 16;
  localparam integer ID_W = 12;
  localparam [5:0] LIST_FULL = 6'd16;

  wire [5:0] total = {1'b0, low_count} + {1'b0, high_count};

  reg [LIST_N*ID_W-1:0] merged;
  reg [3:0] shift;
  integer s;

  // High entries move up behind the low count
  always @* begin
    merged = {LIST_N * ID_W{1'b0}};
    shift  = 4'd0;
    for (s = 0; s < LIST_N; s = s + 1) begin
      if (s < low_count) begin
        merged[ID_W*s+:ID_W] = low_ids[ID_W*s+:ID_W];
      end else begin
        shift = s[3:0] - low_count[3:0];
        merged[ID_W*s+:ID_W] = high_ids[ID_W*shift+:ID_W];
      end
    end
  end

  always @(posedge clk) begin
    ids <= merged;
    count <= (total > LIST_FULL) ? LIST_FULL[4:0] : total[4:0];
    overflow <= low_overflow || high_overflow || (total > LIST_FULL);
  end

endmodule
