// Packet buffer cell banks and their arbitration
//
// Cell c is row c/4 of bank c mod 4, and a row holds the 256-byte cell and
// the index of the frame's next cell. Each bank serves one access a cycle. A
// cell write always takes its bank, and reads share a bank round-robin. A
// request is accepted when it wins its bank, so its response follows exactly
// two cycles later. The writer finishes at most three cells in consecutive
// cycles (a frame's last cell, then a one-beat frame reserved earlier, and the
// next frame must first be reserved), so a read waits at most three cycles
// for writes.
module mw_pbf_rd #(
    parameter integer CELLS = 4096
) (
    clk,
    rst_n,
    init_done,
    req_valid,
    req_ready,
    req_cell,
    rsp_valid,
    rsp_word,
    cell_wr_valid,
    cell_wr_cell,
    cell_wr_word,
    cell_wr_grant
);

  `include "mw_mem_if.vh"

  localparam integer CELL_W = $clog2(CELLS);
  localparam integer WORD_W = PBF_CELL_W + CELL_W;
  localparam integer BANKS = 4;
  localparam integer BANK_W = 2;
  localparam integer ROWS = CELLS / BANKS;
  localparam integer ROW_W = CELL_W - BANK_W;
  localparam integer CLIENTS = 4;
  localparam integer CLIENT_W = 2;

  input wire clk;
  input wire rst_n;
  input wire init_done;

  input wire [CLIENTS-1:0] req_valid;
  output wire [CLIENTS-1:0] req_ready;
  input wire [CLIENTS*CELL_W-1:0] req_cell;
  output reg [CLIENTS-1:0] rsp_valid;
  output reg [CLIENTS*WORD_W-1:0] rsp_word;

  input wire cell_wr_valid;
  input wire [CELL_W-1:0] cell_wr_cell;
  input wire [WORD_W-1:0] cell_wr_word;
  output wire cell_wr_grant;

  genvar b;
  genvar g;
  integer m;
  integer n;
  integer r;

  // Requests per bank
  wire [CLIENTS*BANKS-1:0] pbf_bank_req;

  generate
    for (g = 0; g < CLIENTS; g = g + 1) begin : g_client
      wire [BANK_W-1:0] bank = req_cell[g*CELL_W+:BANK_W];

      for (b = 0; b < BANKS; b = b + 1) begin : g_bank_req
        assign pbf_bank_req[b*CLIENTS+g] = init_done && req_valid[g] && (bank == b[BANK_W-1:0]);
      end
    end
  endgenerate

  // Banks
  wire [BANKS-1:0] pbf_write_go;
  wire [CLIENTS*BANKS-1:0] pbf_bank_grant;
  wire [BANKS-1:0] pbf_read_go;
  reg [BANKS-1:0] pbf_read_s1;
  reg [BANKS*CLIENT_W-1:0] pbf_client_s1;
  wire [BANKS*WORD_W-1:0] pbf_bank_word;

  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      wire [CLIENTS-1:0] req = pbf_bank_req[b*CLIENTS+:CLIENTS];
      wire [CLIENTS-1:0] grant;
      wire write = cell_wr_valid && (cell_wr_cell[BANK_W-1:0] == b[BANK_W-1:0]);
      reg [ROW_W-1:0] read_row;
      reg [CLIENT_W-1:0] read_client;
      integer k;

      assign pbf_write_go[b] = write;
      assign pbf_read_go[b] = (|req) && !pbf_write_go[b];
      assign pbf_bank_grant[b*CLIENTS+:CLIENTS] = grant & {CLIENTS{pbf_read_go[b]}};

      mw_arb_rr #(
          .N(CLIENTS)
      ) u_arb (
          .clk    (clk),
          .rst_n  (rst_n),
          .req    (req),
          .advance(pbf_read_go[b]),
          .grant  (grant)
      );

      always @* begin
        read_row = {ROW_W{1'b0}};
        read_client = {CLIENT_W{1'b0}};
        for (k = 0; k < CLIENTS; k = k + 1) begin
          if (grant[k]) begin
            read_row = req_cell[k*CELL_W+BANK_W+:ROW_W];
            read_client = k[CLIENT_W-1:0];
          end
        end
      end

      // Read in flight
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pbf_read_s1[b] <= 1'b0;
          pbf_client_s1[b*CLIENT_W+:CLIENT_W] <= {CLIENT_W{1'b0}};
        end else begin
          pbf_read_s1[b] <= pbf_read_go[b];
          pbf_client_s1[b*CLIENT_W+:CLIENT_W] <= read_client;
        end
      end

      mw_ram_1rw #(
          .WIDTH (WORD_W),
          .DEPTH (ROWS),
          .ADDR_W(ROW_W)
      ) u_cells (
          .clk  (clk),
          .en   (pbf_write_go[b] || pbf_read_go[b]),
          .we   (pbf_write_go[b]),
          .addr (pbf_write_go[b] ? cell_wr_cell[CELL_W-1:BANK_W] : read_row),
          .wdata(cell_wr_word),
          .rdata(pbf_bank_word[b*WORD_W+:WORD_W])
      );
    end
  endgenerate

  assign cell_wr_grant = |pbf_write_go;

  // Each request targets one bank, so it is ready when that bank grants it
  generate
    for (g = 0; g < CLIENTS; g = g + 1) begin : g_ready
      assign req_ready[g] = pbf_bank_grant[0*CLIENTS+g] || pbf_bank_grant[1*CLIENTS+g] ||
          pbf_bank_grant[2*CLIENTS+g] || pbf_bank_grant[3*CLIENTS+g];
    end
  endgenerate

  // Responses, registered per client
  reg [CLIENTS-1:0] pbf_rsp_hit;
  reg [CLIENTS*WORD_W-1:0] pbf_rsp_mux;

  always @* begin
    pbf_rsp_hit = {CLIENTS{1'b0}};
    for (m = 0; m < CLIENTS; m = m + 1) begin
      pbf_rsp_mux[m*WORD_W+:WORD_W] = {WORD_W{1'b0}};
      for (n = 0; n < BANKS; n = n + 1) begin
        if (pbf_read_s1[n] && (pbf_client_s1[n*CLIENT_W+:CLIENT_W] == m[CLIENT_W-1:0])) begin
          pbf_rsp_hit[m] = 1'b1;
          pbf_rsp_mux[m*WORD_W+:WORD_W] = pbf_bank_word[n*WORD_W+:WORD_W];
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid <= {CLIENTS{1'b0}};
    end else begin
      rsp_valid <= pbf_rsp_hit;
    end
  end

  always @(posedge clk) begin
    for (r = 0; r < CLIENTS; r = r + 1) begin
      if (pbf_rsp_hit[r]) begin
        rsp_word[r*WORD_W+:WORD_W] <= pbf_rsp_mux[r*WORD_W+:WORD_W];
      end
    end
  end

endmodule
