// Common-block test wrapper
module mw_common_tb (
    input logic clk,
    // The checkers also sample the reset in disable iff.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input  logic        fifo_a_wr_valid,
    output logic        fifo_a_wr_ready,
    input  logic [15:0] fifo_a_wr_data,
    output logic        fifo_a_rd_valid,
    input  logic        fifo_a_rd_ready,
    output logic [15:0] fifo_a_rd_data,
    output logic [ 2:0] fifo_a_count,

    input  logic        fifo_b_wr_valid,
    output logic        fifo_b_wr_ready,
    input  logic [15:0] fifo_b_wr_data,
    output logic        fifo_b_rd_valid,
    input  logic        fifo_b_rd_ready,
    output logic [15:0] fifo_b_rd_data,
    output logic [ 2:0] fifo_b_count,

    input  logic        fifo_ram_a_wr_valid,
    output logic        fifo_ram_a_wr_ready,
    input  logic [15:0] fifo_ram_a_wr_data,
    output logic        fifo_ram_a_rd_valid,
    input  logic        fifo_ram_a_rd_ready,
    output logic [15:0] fifo_ram_a_rd_data,
    output logic [ 3:0] fifo_ram_a_count,

    input  logic        fifo_ram_b_wr_valid,
    output logic        fifo_ram_b_wr_ready,
    input  logic [15:0] fifo_ram_b_wr_data,
    output logic        fifo_ram_b_rd_valid,
    input  logic        fifo_ram_b_rd_ready,
    output logic [15:0] fifo_ram_b_rd_data,
    output logic [ 2:0] fifo_ram_b_count,

    input  logic        skid_in_valid,
    output logic        skid_in_ready,
    input  logic [15:0] skid_in_data,
    output logic        skid_out_valid,
    input  logic        skid_out_ready,
    output logic [15:0] skid_out_data,

    input  logic [4:0] arb_req,
    input  logic       arb_advance,
    output logic [4:0] arb_grant,

    input  logic [63:0] crc64_data,
    output logic [31:0] crc64_out,
    input  logic [71:0] crc72_data,
    output logic [31:0] crc72_out,

    input  logic [12:0] ffs_vec,
    output logic        ffs_found,
    output logic [ 3:0] ffs_index,

    input  logic        ram_en,
    input  logic        ram_we,
    input  logic [ 3:0] ram_addr,
    input  logic [15:0] ram_wdata,
    output logic [15:0] ram_rdata,

    input  logic        ram2_rd_en,
    input  logic [ 3:0] ram2_rd_addr,
    output logic [15:0] ram2_rd_data,
    input  logic        ram2_wr_en,
    input  logic [ 3:0] ram2_wr_addr,
    input  logic [15:0] ram2_wr_data,

    input  logic        slot_rd_en,
    input  logic [ 3:0] slot_rd_addr,
    output logic [15:0] slot_rd_data,
    input  logic        slot_wr_en,
    input  logic [ 3:0] slot_wr_addr,
    input  logic [15:0] slot_wr_data,

    // Tiled RAMs beside plain arrays of the same shape, driven alike
    input  logic        tile_en,
    input  logic        tile_we,
    input  logic [ 8:0] tile_addr,
    input  logic [69:0] tile_wdata,
    output logic [69:0] tile_plain_rdata,
    output logic [69:0] tile_tiled_rdata,
    input  logic        tile2_rd_en,
    input  logic [ 7:0] tile2_rd_addr,
    input  logic        tile2_wr_en,
    input  logic [ 7:0] tile2_wr_addr,
    input  logic [99:0] tile2_wr_data,
    output logic [99:0] tile2_plain_rd_data,
    output logic [99:0] tile2_tiled_rd_data
);

  // Flop FIFOs, power-of-two and odd depth
  mw_fifo #(
      .WIDTH(16),
      .DEPTH(4),
      .CNT_W(3)
  ) u_fifo_a (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(fifo_a_wr_valid),
      .wr_ready(fifo_a_wr_ready),
      .wr_data (fifo_a_wr_data),
      .rd_valid(fifo_a_rd_valid),
      .rd_ready(fifo_a_rd_ready),
      .rd_data (fifo_a_rd_data),
      .count   (fifo_a_count)
  );

  mw_fifo #(
      .WIDTH(16),
      .DEPTH(5),
      .CNT_W(3)
  ) u_fifo_b (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(fifo_b_wr_valid),
      .wr_ready(fifo_b_wr_ready),
      .wr_data (fifo_b_wr_data),
      .rd_valid(fifo_b_rd_valid),
      .rd_ready(fifo_b_rd_ready),
      .rd_data (fifo_b_rd_data),
      .count   (fifo_b_count)
  );

  // RAM FIFOs, power-of-two and odd depth
  mw_fifo_ram #(
      .WIDTH (16),
      .DEPTH (8),
      .ADDR_W(3),
      .CNT_W (4)
  ) u_fifo_ram_a (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(fifo_ram_a_wr_valid),
      .wr_ready(fifo_ram_a_wr_ready),
      .wr_data (fifo_ram_a_wr_data),
      .rd_valid(fifo_ram_a_rd_valid),
      .rd_ready(fifo_ram_a_rd_ready),
      .rd_data (fifo_ram_a_rd_data),
      .count   (fifo_ram_a_count)
  );

  mw_fifo_ram #(
      .WIDTH (16),
      .DEPTH (5),
      .ADDR_W(3),
      .CNT_W (3)
  ) u_fifo_ram_b (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(fifo_ram_b_wr_valid),
      .wr_ready(fifo_ram_b_wr_ready),
      .wr_data (fifo_ram_b_wr_data),
      .rd_valid(fifo_ram_b_rd_valid),
      .rd_ready(fifo_ram_b_rd_ready),
      .rd_data (fifo_ram_b_rd_data),
      .count   (fifo_ram_b_count)
  );

  mw_skid #(
      .WIDTH(16)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (skid_in_valid),
      .in_ready (skid_in_ready),
      .in_data  (skid_in_data),
      .out_valid(skid_out_valid),
      .out_ready(skid_out_ready),
      .out_data (skid_out_data)
  );

  mw_arb_rr #(
      .N(5)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (arb_req),
      .advance(arb_advance),
      .grant  (arb_grant)
  );

  mw_crc #(
      .DATA_W(64)
  ) u_crc64 (
      .data_in(crc64_data),
      .crc_out(crc64_out)
  );

  mw_crc #(
      .DATA_W(72)
  ) u_crc72 (
      .data_in(crc72_data),
      .crc_out(crc72_out)
  );

  mw_ffs #(
      .N    (13),
      .IDX_W(4)
  ) u_ffs (
      .vec  (ffs_vec),
      .found(ffs_found),
      .index(ffs_index)
  );

  mw_ram_1rw #(
      .WIDTH (16),
      .DEPTH (16),
      .ADDR_W(4)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  mw_ram_1r1w #(
      .WIDTH (16),
      .DEPTH (16),
      .ADDR_W(4)
  ) u_ram2 (
      .clk    (clk),
      .rd_en  (ram2_rd_en),
      .rd_addr(ram2_rd_addr),
      .rd_data(ram2_rd_data),
      .wr_en  (ram2_wr_en),
      .wr_addr(ram2_wr_addr),
      .wr_data(ram2_wr_data)
  );

  mw_slot_ram #(
      .WIDTH (16),
      .DEPTH (16),
      .ADDR_W(4)
  ) u_slot (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (slot_rd_en),
      .rd_addr(slot_rd_addr),
      .rd_data(slot_rd_data),
      .wr_en  (slot_wr_en),
      .wr_addr(slot_wr_addr),
      .wr_data(slot_wr_data)
  );

  // 300 x 70 in fakeram7 tiles (three rows of two), 200 x 100 in fakeregfile tiles (two by two)
  mw_ram_1rw #(
      .WIDTH (70),
      .DEPTH (300),
      .ADDR_W(9)
  ) u_tile_plain (
      .clk  (clk),
      .en   (tile_en),
      .we   (tile_we),
      .addr (tile_addr),
      .wdata(tile_wdata),
      .rdata(tile_plain_rdata)
  );

  mw_ram_1rw #(
      .WIDTH      (70),
      .DEPTH      (300),
      .ADDR_W     (9),
      .FORCE_TILES(1)
  ) u_tile_tiled (
      .clk  (clk),
      .en   (tile_en),
      .we   (tile_we),
      .addr (tile_addr),
      .wdata(tile_wdata),
      .rdata(tile_tiled_rdata)
  );

  mw_ram_1r1w #(
      .WIDTH (100),
      .DEPTH (200),
      .ADDR_W(8)
  ) u_tile2_plain (
      .clk    (clk),
      .rd_en  (tile2_rd_en),
      .rd_addr(tile2_rd_addr),
      .rd_data(tile2_plain_rd_data),
      .wr_en  (tile2_wr_en),
      .wr_addr(tile2_wr_addr),
      .wr_data(tile2_wr_data)
  );

  mw_ram_1r1w #(
      .WIDTH      (100),
      .DEPTH      (200),
      .ADDR_W     (8),
      .FORCE_TILES(1)
  ) u_tile2_tiled (
      .clk    (clk),
      .rd_en  (tile2_rd_en),
      .rd_addr(tile2_rd_addr),
      .rd_data(tile2_tiled_rd_data),
      .wr_en  (tile2_wr_en),
      .wr_addr(tile2_wr_addr),
      .wr_data(tile2_wr_data)
  );

endmodule
