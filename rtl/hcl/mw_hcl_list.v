// First 16 set bits of a group vector, lowest first
//
// We peel the lowest set bit twice per stage over 8 stages. Peel p always fills list entry p,
// because once a peel finds nothing every later peel finds nothing too. A bit left after the
// 16th peel means the group matched more than 16 rules.
module mw_hcl_list (
    input wire clk,

    input wire [255:0] vec_s22,

    output wire [16*8-1:0] ids_s30,
    output wire [     4:0] count_s30,
    output wire            overflow_s30
);

  localparam integer STEPS = 8;
  localparam integer LIST_N = 16;

  wire [       255:0] vec_step  [0:STEPS];
  wire [LIST_N*8-1:0] ids_step  [0:STEPS];
  wire [         4:0] count_step[0:STEPS];

  assign vec_step[0]   = vec_s22;
  assign ids_step[0]   = {LIST_N * 8{1'b0}};
  assign count_step[0] = 5'd0;

  genvar s;
  generate
    for (s = 0; s < STEPS; s = s + 1) begin : g_step
      wire         first_found;
      wire [  7:0] first_index;
      wire [255:0] first_cleared = vec_step[s] & ~({255'd0, first_found} << first_index);
      wire         second_found;
      wire [  7:0] second_index;
      wire [255:0] second_cleared = first_cleared & ~({255'd0, second_found} << second_index);

      mw_hcl_first u_first (
          .vec  (vec_step[s]),
          .found(first_found),
          .index(first_index)
      );

      mw_hcl_first u_second (
          .vec  (first_cleared),
          .found(second_found),
          .index(second_index)
      );

      reg [       255:0] vec_out;
      reg [LIST_N*8-1:0] ids_out;
      reg [         4:0] count_out;

      // Two peels
      always @(posedge clk) begin
        vec_out <= second_cleared;
        ids_out <= ids_step[s];
        ids_out[16*s+:8] <= first_found ? first_index : 8'd0;
        ids_out[16*s+8+:8] <= second_found ? second_index : 8'd0;
        count_out <= count_step[s] + {4'd0, first_found} + {4'd0, second_found};
      end

      assign vec_step[s+1]   = vec_out;
      assign ids_step[s+1]   = ids_out;
      assign count_step[s+1] = count_out;
    end
  endgenerate

  assign ids_s30 = ids_step[STEPS];
  assign count_s30 = count_step[STEPS];
  assign overflow_s30 = |vec_step[STEPS];

endmodule
