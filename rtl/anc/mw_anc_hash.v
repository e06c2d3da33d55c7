// Three H3 hashes of one anchor window
module mw_anc_hash (
    window,
    index
);
  parameter integer CLASS = 0;

  `include "mw_tbl.vh"
  `include "mw_anc_h3.vh"

  localparam integer INDEX_W = 16;
  localparam integer WIN = (CLASS == 0) ? 4 : (CLASS == 1) ? 8 : 16;

  input wire [8*WIN-1:0] window;
  output wire [ANC_HASHES*INDEX_W-1:0] index;

  genvar gk;
  genvar go;
  generate
    for (gk = 0; gk < ANC_HASHES; gk = gk + 1) begin : g_hash
      for (go = 0; go < INDEX_W; go = go + 1) begin : g_bit
        localparam [127:0] COLUMN = ANC_H3_COL[((CLASS*ANC_HASHES+gk)*INDEX_W+go)*128+:128];
        assign index[gk*INDEX_W+go] = ^(window & COLUMN[8*WIN-1:0]);
      end
    end
  endgenerate

endmodule
