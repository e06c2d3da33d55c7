// Mirror requests and the release of mirrored frames
//
// A frame with the mirror bit gets one of MIR_DEPTH tags at its verdict, and
// its handle and length go to mw_hif in verdict order. When egress frees a
// mirrored frame, we park it under its tag instead of freeing it, so egress
// goes on. mw_hif answers each request with mir_done, in request order, once
// it has read the frame's last cell, and parked frames are then freed in tag
// order ahead of the frees that pass straight through.
module mw_vdt_mirror (
    clk,
    rst_n,
    req_valid,
    req_handle,
    req_len,
    req_room,
    req_tag,
    mir_valid,
    mir_ready,
    mir_handle,
    mir_len,
    mir_done,
    egr_valid,
    egr_ready,
    egr_head,
    egr_cells,
    egr_tag,
    free_valid,
    free_ready,
    free_head,
    free_cells,
    done_valid,
    done_epoch
);

  `include "mw_stream.vh"

  parameter integer MIR_DEPTH = 8;
  localparam integer MTAG_W = $clog2(MIR_DEPTH);
  localparam integer TAG_W = 1 + MTAG_W + EPOCH_W;
  localparam integer PARK_W = HANDLE_W + CELLS_W + EPOCH_W;
  localparam integer MIRROR_BIT = TAG_W - 1;
  localparam [MTAG_W-1:0] MTAG_ONE = 1;

  input wire clk;
  input wire rst_n;

  // Verdicts with the mirror bit
  input wire req_valid;
  input wire [HANDLE_W-1:0] req_handle;
  input wire [LEN_W-1:0] req_len;
  output wire req_room;
  output wire [MTAG_W-1:0] req_tag;

  // Requests to mw_hif
  output wire mir_valid;
  input wire mir_ready;
  output wire [HANDLE_W-1:0] mir_handle;
  output wire [LEN_W-1:0] mir_len;
  input wire mir_done;

  // Frees from egress, with their tags
  input wire egr_valid;
  output wire egr_ready;
  input wire [HANDLE_W-1:0] egr_head;
  input wire [CELLS_W-1:0] egr_cells;
  input wire [TAG_W-1:0] egr_tag;

  // Free port of mw_pbf
  output wire free_valid;
  input wire free_ready;
  output wire [HANDLE_W-1:0] free_head;
  output wire [CELLS_W-1:0] free_cells;

  // Frames freed, for the swap drain
  output reg done_valid;
  output reg [EPOCH_W-1:0] done_epoch;

  // ---------------------------------------------------------------------------
  // Tags and the request queue

  reg [MIR_DEPTH-1:0] mir_busy;
  reg [MIR_DEPTH-1:0] mir_finished;
  reg [MIR_DEPTH-1:0] mir_parked;
  reg [MTAG_W-1:0] mir_tail;
  reg [MTAG_W-1:0] mir_done_ptr;
  reg [MTAG_W-1:0] mir_rel_ptr;
  reg [PARK_W-1:0] mir_park[0:MIR_DEPTH-1];

  wire mir_queue_ready;
  wire [MTAG_W:0] mir_queue_count;

  assign req_room = !mir_busy[mir_tail] && mir_queue_ready;
  assign req_tag  = mir_tail;

  mw_fifo #(
      .WIDTH(HANDLE_W + LEN_W),
      .DEPTH(MIR_DEPTH),
      .CNT_W(MTAG_W + 1)
  ) u_request (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(req_valid),
      .wr_ready(mir_queue_ready),
      .wr_data ({req_handle, req_len}),
      .rd_valid(mir_valid),
      .rd_ready(mir_ready),
      .rd_data ({mir_handle, mir_len}),
      .count   (mir_queue_count)
  );

  // ---------------------------------------------------------------------------
  // Free port: a finished parked frame first, a choice offered is held

  wire egr_mirrored = egr_tag[MIRROR_BIT];
  wire [MTAG_W-1:0] egr_mtag = egr_tag[EPOCH_W+:MTAG_W];
  wire mir_rel_ready = mir_parked[mir_rel_ptr] && mir_finished[mir_rel_ptr];
  wire [PARK_W-1:0] mir_rel_entry = mir_park[mir_rel_ptr];

  reg mir_hold;
  reg mir_hold_rel;

  wire mir_pick_rel = mir_hold ? mir_hold_rel : mir_rel_ready;
  wire mir_free_fire = free_valid && free_ready;
  wire mir_park_take = egr_valid && egr_mirrored;

  assign egr_ready  = egr_mirrored ? 1'b1 : (!mir_pick_rel && free_ready);
  assign free_valid = mir_pick_rel || (egr_valid && !egr_mirrored);
  assign free_head  = mir_pick_rel ? mir_rel_entry[PARK_W-1-:HANDLE_W] : egr_head;
  assign free_cells = mir_pick_rel ? mir_rel_entry[EPOCH_W+:CELLS_W] : egr_cells;

  wire mir_rel_fire = mir_free_fire && mir_pick_rel;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mir_hold <= 1'b0;
      mir_hold_rel <= 1'b0;
      done_valid <= 1'b0;
      done_epoch <= {EPOCH_W{1'b0}};
    end else begin
      mir_hold <= free_valid && !free_ready;
      mir_hold_rel <= mir_pick_rel;
      done_valid <= mir_free_fire;
      done_epoch <= mir_pick_rel ? mir_rel_entry[EPOCH_W-1:0] : egr_tag[EPOCH_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Tag state

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mir_busy <= {MIR_DEPTH{1'b0}};
      mir_finished <= {MIR_DEPTH{1'b0}};
      mir_parked <= {MIR_DEPTH{1'b0}};
      mir_tail <= {MTAG_W{1'b0}};
      mir_done_ptr <= {MTAG_W{1'b0}};
      mir_rel_ptr <= {MTAG_W{1'b0}};
    end else begin
      if (req_valid && req_room) begin
        mir_busy[mir_tail] <= 1'b1;
        mir_tail <= mir_tail + MTAG_ONE;
      end
      if (mir_done) begin
        mir_finished[mir_done_ptr] <= 1'b1;
        mir_done_ptr <= mir_done_ptr + MTAG_ONE;
      end
      if (mir_park_take) begin
        mir_parked[egr_mtag] <= 1'b1;
      end
      if (mir_rel_fire) begin
        mir_busy[mir_rel_ptr] <= 1'b0;
        mir_finished[mir_rel_ptr] <= 1'b0;
        mir_parked[mir_rel_ptr] <= 1'b0;
        mir_rel_ptr <= mir_rel_ptr + MTAG_ONE;
      end
    end
  end

  always @(posedge clk) begin
    if (mir_park_take) begin
      mir_park[egr_mtag] <= {egr_head, egr_cells, egr_tag[EPOCH_W-1:0]};
    end
  end

  // The queue count is not needed beyond its ready
  /* verilator lint_off UNUSEDSIGNAL */
  wire mir_unused = &{1'b0, mir_queue_count};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
