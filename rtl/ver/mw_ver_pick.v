// Lowest set bit of a vector by a tree of pairwise picks, eight levels for 256 bits
module mw_ver_pick #(
    parameter integer N = 192
) (
    input  wire [N-1:0] vec,
    output wire         found,
    output wire [  7:0] index
);

  // Level k holds 256 >> k nodes from node 512 - (512 >> k) on
  localparam integer LEAVES = 256;
  localparam integer NODES = 2 * LEAVES - 1;

  wire [  NODES-1:0] node_found;
  wire [8*NODES-1:0] node_index;

  assign node_found[LEAVES-1:0]   = {{(LEAVES - N) {1'b0}}, vec};
  assign node_index[8*LEAVES-1:0] = {(8 * LEAVES) {1'b0}};

  genvar level;
  genvar node;
  generate
    for (level = 1; level <= 8; level = level + 1) begin : g_level
      localparam integer BELOW = 2 * LEAVES - (2 * LEAVES >> (level - 1));
      localparam integer HERE = 2 * LEAVES - (2 * LEAVES >> level);
      localparam [7:0] HIGH_BIT = 8'd1 << (level - 1);

      for (node = 0; node < (LEAVES >> level); node = node + 1) begin : g_node
        wire low_found = node_found[BELOW+2*node];
        wire high_found = node_found[BELOW+2*node+1];
        wire [7:0] low_index = node_index[8*(BELOW+2*node)+:8];
        wire [7:0] high_index = node_index[8*(BELOW+2*node+1)+:8];

        assign node_found[HERE+node] = low_found || high_found;
        assign node_index[8*(HERE+node)+:8] = low_found ? low_index : (high_index | HIGH_BIT);
      end
    end
  endgenerate

  assign found = node_found[NODES-1];
  assign index = node_index[8*(NODES-1)+:8];

endmodule
