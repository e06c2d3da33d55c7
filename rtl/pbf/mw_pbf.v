// A frame is written once, as whole cells linked through the link RAM, and
// read by four clients a cell at a time. The writer, the free list and the
// banks are separate blocks. Client order in the read block is scanner,
// egress, hold move, mirror.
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
    mac_room,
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

  output reg mac_room;
  output wire init_done;
  output wire [1:0] evt;

  localparam integer CELL_W = $clog2(CELLS);
  localparam integer COUNT_W = CELL_W + 1;
  localparam integer WORD_W = PBF_CELL_W + CELL_W;
  localparam integer CLIENTS = 4;
  localparam integer EVT_RSV_WAIT = 0;
  localparam integer EVT_REINJ = 1;

  genvar g;

  wire pbf_head_valid;
  wire [CELL_W-1:0] pbf_head_cell;
  wire pbf_pop;
  wire pbf_push;
  wire [CELL_W-1:0] pbf_push_cell;
  wire [COUNT_W-1:0] pbf_free_count;
  wire pbf_link_wr_en;
  wire [CELL_W-1:0] pbf_link_wr_addr;
  wire [CELL_W-1:0] pbf_link_wr_data;
  wire pbf_cell_wr_valid;
  wire [CELL_W-1:0] pbf_cell_wr_cell;
  wire [WORD_W-1:0] pbf_cell_wr_word;
  wire pbf_cell_wr_grant;
  wire [1:0] pbf_pend_full;
  wire [2*CELL_W-1:0] pbf_pend_cell;
  wire [COUNT_W-1:0] pbf_avail;
  wire pbf_rsv_wait;

  // Room for a whole MAC frame above the re-injection reserve. mw_prs admits a MAC frame
  // into its mux only while this is set, so a MAC frame never waits for cells in front of
  // the re-injected frames that would free them.
  localparam integer MAC_ROOM = PBF_REINJ_CELLS + PBF_FRAME_CELLS_MAX;
  localparam [COUNT_W-1:0] MAC_ROOM_CELLS = MAC_ROOM[COUNT_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mac_room <= 1'b0;
    end else begin
      mac_room <= (pbf_avail >= MAC_ROOM_CELLS);
    end
  end

  // Free list and release walk
  mw_pbf_free #(
      .CELLS(CELLS)
  ) u_free (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_done      (init_done),
      .egr_free_valid (egr_free_valid),
      .egr_free_ready (egr_free_ready),
      .egr_free_head  (egr_free_head),
      .egr_free_cells (egr_free_cells),
      .hold_free_valid(hold_free_valid),
      .hold_free_ready(hold_free_ready),
      .hold_free_head (hold_free_head),
      .hold_free_cells(hold_free_cells),
      .link_wr_en     (pbf_link_wr_en),
      .link_wr_addr   (pbf_link_wr_addr),
      .link_wr_data   (pbf_link_wr_data),
      .head_valid     (pbf_head_valid),
      .head_cell      (pbf_head_cell),
      .pop            (pbf_pop),
      .push           (pbf_push),
      .push_cell      (pbf_push_cell),
      .free_count     (pbf_free_count)
  );

  // Reservations and the write stream
  mw_pbf_wr #(
      .CELLS(CELLS)
  ) u_wr (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (init_done),
      .rsv_valid    (rsv_valid),
      .rsv_ready    (rsv_ready),
      .rsv_cells    (rsv_cells),
      .rsv_reinj    (rsv_reinj),
      .rsv_handle   (rsv_handle),
      .wr_valid     (wr_valid),
      .wr_ready     (wr_ready),
      .wr_data      (wr_data),
      .wr_last      (wr_last),
      .wr_bytes     (wr_bytes),
      .free_valid   (pbf_head_valid),
      .free_cell    (pbf_head_cell),
      .free_pop     (pbf_pop),
      .free_push    (pbf_push),
      .link_wr_en   (pbf_link_wr_en),
      .link_wr_addr (pbf_link_wr_addr),
      .link_wr_data (pbf_link_wr_data),
      .cell_wr_valid(pbf_cell_wr_valid),
      .cell_wr_cell (pbf_cell_wr_cell),
      .cell_wr_word (pbf_cell_wr_word),
      .cell_wr_grant(pbf_cell_wr_grant),
      .pend_full    (pbf_pend_full),
      .pend_cell    (pbf_pend_cell),
      .cur_handle   (cur_handle),
      .cur_bytes    (cur_bytes),
      .cur_active   (cur_active),
      .avail        (pbf_avail),
      .rsv_wait     (pbf_rsv_wait)
  );

  // Read clients
  wire [CLIENTS-1:0] pbf_req_valid = {
    mirr_req_valid, hold_req_valid, egr_req_valid, scan_req_valid
  };
  wire [CLIENTS*CELL_W-1:0] pbf_req_cell = {
    mirr_req_cell[CELL_W-1:0],
    hold_req_cell[CELL_W-1:0],
    egr_req_cell[CELL_W-1:0],
    scan_req_cell[CELL_W-1:0]
  };
  wire [CLIENTS-1:0] pbf_req_ready;
  wire [CLIENTS-1:0] pbf_rsp_valid;
  wire [CLIENTS*WORD_W-1:0] pbf_rsp_word;

  mw_pbf_rd #(
      .CELLS(CELLS)
  ) u_rd (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (init_done),
      .req_valid    (pbf_req_valid),
      .req_ready    (pbf_req_ready),
      .req_cell     (pbf_req_cell),
      .rsp_valid    (pbf_rsp_valid),
      .rsp_word     (pbf_rsp_word),
      .cell_wr_valid(pbf_cell_wr_valid),
      .cell_wr_cell (pbf_cell_wr_cell),
      .cell_wr_word (pbf_cell_wr_word),
      .cell_wr_grant(pbf_cell_wr_grant)
  );

  assign {mirr_req_ready, hold_req_ready, egr_req_ready, scan_req_ready} = pbf_req_ready;
  assign {mirr_rsp_valid, hold_rsp_valid, egr_rsp_valid, scan_rsp_valid} = pbf_rsp_valid;

  wire [CLIENTS*PBF_CELL_W-1:0] pbf_rsp_data;
  wire [  CLIENTS*HANDLE_W-1:0] pbf_rsp_next;

  generate
    for (g = 0; g < CLIENTS; g = g + 1) begin : g_rsp
      assign pbf_rsp_data[g*PBF_CELL_W+:PBF_CELL_W] = pbf_rsp_word[g*WORD_W+:PBF_CELL_W];
      assign pbf_rsp_next[g*HANDLE_W+:HANDLE_W] = {
        {(HANDLE_W - CELL_W) {1'b0}}, pbf_rsp_word[g*WORD_W+PBF_CELL_W+:CELL_W]
      };
    end
  endgenerate

  assign {mirr_rsp_data, hold_rsp_data, egr_rsp_data, scan_rsp_data} = pbf_rsp_data;
  assign {mirr_rsp_next, hold_rsp_next, egr_rsp_next, scan_rsp_next} = pbf_rsp_next;

  // Events
  reg [1:0] pbf_evt;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pbf_evt <= 2'd0;
    end else begin
      pbf_evt[EVT_RSV_WAIT] <= pbf_rsv_wait;
      pbf_evt[EVT_REINJ] <= rsv_valid && rsv_ready && rsv_reinj;
    end
  end

  assign evt = pbf_evt;

  // The bound checker reads the counts and the pending cells. Handle bits above the cell index are
  // zero when CELLS is below 4,096.
  /* verilator lint_off UNUSEDSIGNAL */
  wire pbf_unused = &{
    pbf_push_cell,
    pbf_free_count,
    pbf_avail,
    pbf_pend_full,
    pbf_pend_cell,
    scan_req_cell,
    egr_req_cell,
    hold_req_cell,
    mirr_req_cell
  };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
