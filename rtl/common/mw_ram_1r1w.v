// Two-port RAM wrapper (one read, one write)
module mw_ram_1r1w #(
    parameter integer WIDTH       = 32,
    parameter integer DEPTH       = 1024,
    parameter integer ADDR_W      = 10,
    parameter integer FORCE_TILES = 0
) (
    input  wire              clk,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data
);

  // With MW_RAM_MACROS defined, as make synth does, an array over 4,096 bits
  // is built from fakeregfile tiles. Other builds use the plain array unless
  // FORCE_TILES is set, which the common-block test does to compare the two.
  // A read of the address written in the same cycle returns the old data in
  // both, so callers forward.

`ifdef MW_RAM_MACROS
  localparam integer USE_TILES = ((WIDTH * DEPTH > 4096) || (FORCE_TILES != 0)) ? 1 : 0;
`else
  localparam integer USE_TILES = (FORCE_TILES != 0) ? 1 : 0;
`endif

  // Tile shapes: 0 is 128x64, 1 is 64x64, 2 is 32x46
  function integer tile_area;
    input integer kind;
    integer words, bits, area;
    begin
      words = (kind == 0) ? 128 : (kind == 1) ? 64 : 32;
      bits = (kind == 2) ? 46 : 64;
      area = (kind == 0) ? 275188 : (kind == 1) ? 229324 : 82413;
      tile_area = ((DEPTH + words - 1) / words) * ((WIDTH + bits - 1) / bits) * area;
    end
  endfunction

  function integer best_tile;
    input integer unused;
    integer kind;
    begin
      best_tile = 0;
      for (kind = 1; kind < 3; kind = kind + 1) begin
        if (tile_area(kind) < tile_area(best_tile)) best_tile = kind;
      end
    end
  endfunction

  localparam integer TILE_KIND = best_tile(0);
  localparam integer TILE_WORDS = (TILE_KIND == 0) ? 128 : (TILE_KIND == 1) ? 64 : 32;
  localparam integer TILE_BITS = (TILE_KIND == 2) ? 46 : 64;
  localparam integer TILE_ADDR_W = (TILE_KIND == 0) ? 7 : (TILE_KIND == 1) ? 6 : 5;
  localparam integer ROWS = (DEPTH + TILE_WORDS - 1) / TILE_WORDS;
  localparam integer COLUMNS = (WIDTH + TILE_BITS - 1) / TILE_BITS;
  localparam integer ROW_W = (ADDR_W > TILE_ADDR_W) ? ADDR_W - TILE_ADDR_W : 1;
  localparam integer EXT_W = TILE_ADDR_W + ROW_W;
  localparam integer PAD_W = COLUMNS * TILE_BITS;

  generate
    if (USE_TILES == 0) begin : g_array
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_q;

`ifdef MW_RAM_BACKDOOR
      // The top-level testbench reads the array through a DPI-C port to compare table
      // loads. Synthesis and the unit builds never define MW_RAM_BACKDOOR.
      `include "mw_ram_backdoor.vh"
`endif

      always @(posedge clk) begin
        if (rd_en) begin
          rd_data_q <= mem[rd_addr];
        end
        if (wr_en) begin
          mem[wr_addr] <= wr_data;
        end
      end

      assign rd_data = rd_data_q;
    end else begin : g_tiles
      // A narrow address is zero-extended to the tile address.
      /* verilator lint_off WIDTHEXPAND */
      wire [EXT_W-1:0] rd_addr_ext = rd_addr;
      wire [EXT_W-1:0] wr_addr_ext = wr_addr;
      wire [PAD_W-1:0] wr_data_pad = wr_data;
      /* verilator lint_on WIDTHEXPAND */
      wire [TILE_ADDR_W-1:0] rd_word = rd_addr_ext[TILE_ADDR_W-1:0];
      wire [TILE_ADDR_W-1:0] wr_word = wr_addr_ext[TILE_ADDR_W-1:0];
      wire [ROW_W-1:0] rd_row = rd_addr_ext[EXT_W-1:TILE_ADDR_W];
      wire [ROW_W-1:0] wr_row = wr_addr_ext[EXT_W-1:TILE_ADDR_W];
      wire [PAD_W-1:0] row_data[0:ROWS-1];
      reg [ROW_W-1:0] rd_row_q;

      // Row of the last read, which picks the tile outputs until the next one
      always @(posedge clk) begin
        if (rd_en) begin
          rd_row_q <= rd_row;
        end
      end

      genvar row, column;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        localparam [ROW_W-1:0] ROW_INDEX = row;
        wire row_rd_en = rd_en && (rd_row == ROW_INDEX);
        wire row_wr_en = wr_en && (wr_row == ROW_INDEX);

        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          wire [TILE_BITS-1:0] tile_wdata = wr_data_pad[column*TILE_BITS+:TILE_BITS];
          wire [TILE_BITS-1:0] tile_rdata;

          if (TILE_KIND == 0) begin : g_128x64
            fakeregfile_128x64 u_tile (
                .rclk     (clk),
                .ren_in   (row_rd_en),
                .raddr_in (rd_word),
                .rdata_out(tile_rdata),
                .wclk     (clk),
                .wen_in   (row_wr_en),
                .waddr_in (wr_word),
                .wdata_in (tile_wdata),
                .wmask_in ({TILE_BITS{1'b1}})
            );
          end else if (TILE_KIND == 1) begin : g_64x64
            fakeregfile_64x64 u_tile (
                .rclk     (clk),
                .ren_in   (row_rd_en),
                .raddr_in (rd_word),
                .rdata_out(tile_rdata),
                .wclk     (clk),
                .wen_in   (row_wr_en),
                .waddr_in (wr_word),
                .wdata_in (tile_wdata),
                .wmask_in ({TILE_BITS{1'b1}})
            );
          end else begin : g_32x46
            fakeregfile_32x46 u_tile (
                .rclk     (clk),
                .ren_in   (row_rd_en),
                .raddr_in (rd_word),
                .rdata_out(tile_rdata),
                .wclk     (clk),
                .wen_in   (row_wr_en),
                .waddr_in (wr_word),
                .wdata_in (tile_wdata),
                .wmask_in ({TILE_BITS{1'b1}})
            );
          end

          assign row_data[row][column*TILE_BITS+:TILE_BITS] = tile_rdata;
        end
      end

      // The padding bits of the last column are never read.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [PAD_W-1:0] rd_data_pad = row_data[rd_row_q];
      /* verilator lint_on UNUSEDSIGNAL */
      assign rd_data = rd_data_pad[WIDTH-1:0];
    end
  endgenerate

endmodule
