// Single-port RAM wrapper
module mw_ram_1rw #(
    parameter integer WIDTH       = 32,
    parameter integer DEPTH       = 1024,
    parameter integer ADDR_W      = 10,
    parameter integer FORCE_TILES = 0
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  // With MW_RAM_MACROS defined, as make synth does, an array over 4,096 bits
  // is built from fakeram7 tiles. Other builds use the plain array unless
  // FORCE_TILES is set, which the common-block test does to compare the two.
  // A write leaves rdata unchanged.

`ifdef MW_RAM_MACROS
  localparam integer USE_TILES = ((WIDTH * DEPTH > 4096) || (FORCE_TILES != 0)) ? 1 : 0;
`else
  localparam integer USE_TILES = (FORCE_TILES != 0) ? 1 : 0;
`endif

  // Tile shapes: 0 is 256x256, 1 is 2048x39, 2 is 64x256, 3 is 128x64, 4 is 256x32
  function integer tile_words;
    input integer kind;
    begin
      case (kind)
        0: tile_words = 256;
        1: tile_words = 2048;
        2: tile_words = 64;
        3: tile_words = 128;
        default: tile_words = 256;
      endcase
    end
  endfunction

  function integer tile_bits;
    input integer kind;
    begin
      case (kind)
        0: tile_bits = 256;
        1: tile_bits = 39;
        2: tile_bits = 256;
        3: tile_bits = 64;
        default: tile_bits = 32;
      endcase
    end
  endfunction

  function integer tile_area;
    input integer kind;
    integer area;
    begin
      case (kind)
        0: area = 2751883;
        1: area = 3353857;
        2: area = 1517411;
        3: area = 343985;
        default: area = 343985;
      endcase
      tile_area = ((DEPTH + tile_words(kind) - 1) / tile_words(kind)) *
          ((WIDTH + tile_bits(kind) - 1) / tile_bits(kind)) * area;
    end
  endfunction

  function integer best_tile;
    input integer unused;
    integer kind;
    begin
      best_tile = 0;
      for (kind = 1; kind < 5; kind = kind + 1) begin
        if (tile_area(kind) < tile_area(best_tile)) best_tile = kind;
      end
    end
  endfunction

  localparam integer TILE_KIND = best_tile(0);
  localparam integer TILE_WORDS = tile_words(TILE_KIND);
  localparam integer TILE_BITS = tile_bits(TILE_KIND);
  localparam integer TILE_ADDR_W = $clog2(TILE_WORDS);
  localparam integer ROWS = (DEPTH + TILE_WORDS - 1) / TILE_WORDS;
  localparam integer COLUMNS = (WIDTH + TILE_BITS - 1) / TILE_BITS;
  localparam integer ROW_W = (ADDR_W > TILE_ADDR_W) ? ADDR_W - TILE_ADDR_W : 1;
  localparam integer EXT_W = TILE_ADDR_W + ROW_W;
  localparam integer PAD_W = COLUMNS * TILE_BITS;

  generate
    if (USE_TILES == 0) begin : g_array
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

`ifdef MW_RAM_BACKDOOR
      // The top-level testbench reads the array through a DPI-C port to compare table
      // loads. Synthesis and the unit builds never define MW_RAM_BACKDOOR.
      `include "mw_ram_backdoor.vh"
`endif

      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            mem[addr] <= wdata;
          end else begin
            rdata_q <= mem[addr];
          end
        end
      end

      assign rdata = rdata_q;
    end else begin : g_tiles
      // A narrow address is zero-extended to the tile address.
      /* verilator lint_off WIDTHEXPAND */
      wire [EXT_W-1:0] addr_ext = addr;
      wire [PAD_W-1:0] wdata_pad = wdata;
      /* verilator lint_on WIDTHEXPAND */
      wire [TILE_ADDR_W-1:0] word = addr_ext[TILE_ADDR_W-1:0];
      wire [ROW_W-1:0] row_select = addr_ext[EXT_W-1:TILE_ADDR_W];
      wire [PAD_W-1:0] row_data[0:ROWS-1];
      reg [ROW_W-1:0] rd_row_q;

      // Row of the last read, which picks the tile outputs until the next one
      always @(posedge clk) begin
        if (en && !we) begin
          rd_row_q <= row_select;
        end
      end

      genvar row, column;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        localparam [ROW_W-1:0] ROW_INDEX = row;
        wire row_en = en && (row_select == ROW_INDEX);

        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          wire [TILE_BITS-1:0] tile_wdata = wdata_pad[column*TILE_BITS+:TILE_BITS];
          wire [TILE_BITS-1:0] tile_rdata;

          if (TILE_KIND == 0) begin : g_256x256
            fakeram7_256x256 u_tile (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(word),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end else if (TILE_KIND == 1) begin : g_2048x39
            fakeram7_2048x39 u_tile (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(word),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end else if (TILE_KIND == 2) begin : g_64x256
            fakeram7_64x256 u_tile (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(word),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end else if (TILE_KIND == 3) begin : g_128x64
            fakeram7_128x64 u_tile (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(word),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end else begin : g_256x32
            fakeram7_256x32 u_tile (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(word),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end

          assign row_data[row][column*TILE_BITS+:TILE_BITS] = tile_rdata;
        end
      end

      // The padding bits of the last column are never read.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [PAD_W-1:0] rdata_pad = row_data[rd_row_q];
      /* verilator lint_on UNUSEDSIGNAL */
      assign rdata = rdata_pad[WIDTH-1:0];
    end
  endgenerate

endmodule
