module mw_pbf (
    clk,
    rst_n,
    rsv_valid,
    rsv_ready,
    rsv_cells,
    rsv_reinj,
    rsv_handle,
    wr_valid,
    wr_ready,
    wr_data,
    wr_last,
    wr_bytes,
    cur_handle,
    cur_bytes,
    cur_active,
    scan_req_valid,
    scan_req_ready,
    scan_req_cell,
    scan_rsp_valid,
    scan_rsp_data,
    scan_rsp_next,
    egr_req_valid,
    egr_req_ready,
    egr_req_cell,
    egr_rsp_valid,
    egr_rsp_data,
    egr_rsp_next,
    hold_req_valid,
    hold_req_ready,
    hold_req_cell,
    hold_rsp_valid,
    hold_rsp_data,
    hold_rsp_next,
    mirr_req_valid,
    mirr_req_ready,
    mirr_req_cell,
    mirr_rsp_valid,
    mirr_rsp_data,
    mirr_rsp_next,
    egr_free_valid,
    egr_free_ready,
    egr_free_head,
    egr_free_cells,
    hold_free_valid,
    hold_free_ready,
    hold_free_head,
    hold_free_cells,
    init_done,
    evt
);
  parameter integer CELLS = 4096;

  `include "mw_stream.vh"
  `include "mw_mem_if.vh"

  input wire clk;
  input wire rst_n;

  // Reservation, one per frame before its first beat
  input wire rsv_valid;
  output wire rsv_ready;
  input wire [CELLS_W-1:0] rsv_cells;
  input wire rsv_reinj;
  output wire [HANDLE_W-1:0] rsv_handle;

  // Frame beats
  input wire wr_valid;
  output wire wr_ready;
  input wire [PBF_BEAT_W-1:0] wr_data;
  input wire wr_last;
  input wire [6:0] wr_bytes;

  // Progress of the frame being written
  output wire [HANDLE_W-1:0] cur_handle;
  output wire [LEN_W-1:0] cur_bytes;
  output wire cur_active;

  // Scanner reads
  input wire scan_req_valid;
  output wire scan_req_ready;
  input wire [HANDLE_W-1:0] scan_req_cell;
  output wire scan_rsp_valid;
  output wire [PBF_CELL_W-1:0] scan_rsp_data;
  output wire [HANDLE_W-1:0] scan_rsp_next;

  // Egress reads
  input wire egr_req_valid;
  output wire egr_req_ready;
  input wire [HANDLE_W-1:0] egr_req_cell;
  output wire egr_rsp_valid;
  output wire [PBF_CELL_W-1:0] egr_rsp_data;
  output wire [HANDLE_W-1:0] egr_rsp_next;

  // Hold-move reads
  input wire hold_req_valid;
  output wire hold_req_ready;
  input wire [HANDLE_W-1:0] hold_req_cell;
  output wire hold_rsp_valid;
  output wire [PBF_CELL_W-1:0] hold_rsp_data;
  output wire [HANDLE_W-1:0] hold_rsp_next;

  // Mirror reads
  input wire mirr_req_valid;
  output wire mirr_req_ready;
  input wire [HANDLE_W-1:0] mirr_req_cell;
  output wire mirr_rsp_valid;
  output wire [PBF_CELL_W-1:0] mirr_rsp_data;
  output wire [HANDLE_W-1:0] mirr_rsp_next;

  // Frame frees
  input wire egr_free_valid;
  output wire egr_free_ready;
  input wire [HANDLE_W-1:0] egr_free_head;
  input wire [CELLS_W-1:0] egr_free_cells;
  input wire hold_free_valid;
  output wire hold_free_ready;
  input wire [HANDLE_W-1:0] hold_free_head;
  input wire [CELLS_W-1:0] hold_free_cells;

  output wire init_done;
  output wire [1:0] evt;

  assign rsv_ready = 1'b0;
  assign rsv_handle = {HANDLE_W{1'b0}};
  assign wr_ready = 1'b0;
  assign cur_handle = {HANDLE_W{1'b0}};
  assign cur_bytes = {LEN_W{1'b0}};
  assign cur_active = 1'b0;
  assign scan_req_ready = 1'b0;
  assign scan_rsp_valid = 1'b0;
  assign scan_rsp_data = {PBF_CELL_W{1'b0}};
  assign scan_rsp_next = {HANDLE_W{1'b0}};
  assign egr_req_ready = 1'b0;
  assign egr_rsp_valid = 1'b0;
  assign egr_rsp_data = {PBF_CELL_W{1'b0}};
  assign egr_rsp_next = {HANDLE_W{1'b0}};
  assign hold_req_ready = 1'b0;
  assign hold_rsp_valid = 1'b0;
  assign hold_rsp_data = {PBF_CELL_W{1'b0}};
  assign hold_rsp_next = {HANDLE_W{1'b0}};
  assign mirr_req_ready = 1'b0;
  assign mirr_rsp_valid = 1'b0;
  assign mirr_rsp_data = {PBF_CELL_W{1'b0}};
  assign mirr_rsp_next = {HANDLE_W{1'b0}};
  assign egr_free_ready = 1'b0;
  assign hold_free_ready = 1'b0;
  assign init_done = 1'b1;
  assign evt = 2'd0;

endmodule
