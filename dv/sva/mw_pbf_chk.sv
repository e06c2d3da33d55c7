// Checker of the packet buffer: cell ownership, reservations and read timing

module mw_pbf_chk #(
    parameter int CELLS  = 4096,
    parameter int CELL_W = 12
) (
    input logic clk,
    input logic rst_n,

    input logic        rsv_valid,
    input logic        rsv_ready,
    input logic [ 5:0] rsv_cells,
    input logic        rsv_reinj,
    input logic [11:0] rsv_handle,
    input logic        wr_valid,
    input logic        wr_ready,
    input logic        wr_last,
    input logic [ 6:0] wr_bytes,
    input logic [11:0] cur_handle,
    input logic [13:0] cur_bytes,
    input logic        cur_active,
    input logic [ 3:0] req_valid,
    input logic [ 3:0] req_ready,
    input logic [ 3:0] rsp_valid,
    input logic        egr_free_valid,
    input logic        egr_free_ready,
    input logic [ 5:0] egr_free_cells,
    input logic        hold_free_valid,
    input logic        hold_free_ready,
    input logic [ 5:0] hold_free_cells,
    input logic        init_done,

    // Internal: free list traffic and counts
    input logic              pbf_pop,
    input logic [CELL_W-1:0] pbf_head_cell,
    input logic              pbf_push,
    input logic [CELL_W-1:0] pbf_push_cell,
    input logic [  CELL_W:0] pbf_free_count,
    input logic [  CELL_W:0] pbf_avail,

    // Internal: cell writes and the cells waiting for them
    input logic                pbf_cell_wr_valid,
    input logic                pbf_cell_wr_grant,
    input logic [         1:0] pbf_pend_full,
    input logic [2*CELL_W-1:0] pbf_pend_cell,
    input logic [4*CELL_W-1:0] pbf_req_cell
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  localparam int ReinjCells = 36;

  logic rsv_fire;
  logic wr_fire;
  logic take;

  assign rsv_fire = rsv_valid && rsv_ready;
  assign wr_fire  = wr_valid && wr_ready;
  assign take     = pbf_pop && !rsv_fire;

  // Closed until the init sweep is done
  a_closed_in_init :
  assert property (!init_done |-> !rsv_ready && !wr_ready && req_ready == '0 &&
      !egr_free_ready && !hold_free_ready);

  // Client rules
  a_rsv_cells :
  assert property (rsv_valid |-> rsv_cells >= 6'd1 && rsv_cells <= 6'd36);
  a_rsv_hold :
  assert property (rsv_valid && !rsv_ready |=> rsv_valid && $stable({rsv_cells, rsv_reinj}));
  a_wr_full_beats :
  assert property (wr_valid && !wr_last |-> wr_bytes == 7'd64);
  a_wr_bytes :
  assert property (wr_valid |-> wr_bytes >= 7'd1 && wr_bytes <= 7'd64);
  a_egr_free_cells :
  assert property (egr_free_valid |-> egr_free_cells != '0);
  a_hold_free_cells :
  assert property (hold_free_valid |-> hold_free_cells != '0);

  // The writer takes a cell only for a full cell of a frame that goes on
  a_take_on_beat :
  assert property (take |-> wr_fire && !wr_last);

  // A reservation leaves the re-injection cells to re-injected frames
  a_rsv_room :
  assert property (rsv_fire |-> pbf_avail >= (CELL_W + 1)'(rsv_cells) +
      (rsv_reinj ? '0 : (CELL_W + 1)'(ReinjCells)));
  a_handle_is_head :
  assert property (rsv_fire |-> rsv_handle == 12'(pbf_head_cell) && pbf_pop);

  // Reads answer two cycles after they are accepted
  for (genvar c = 0; c < 4; c++) begin : g_client
    a_rsp_latency :
    assert property (req_valid[c] && req_ready[c] |-> ##2 rsp_valid[c]);
    a_rsp_requested :
    assert property (rsp_valid[c] |-> $past(req_valid[c] && req_ready[c], 2));
  end

  // A cell write never waits, and a read request is served within a bound
  // (three other clients, and at most three write cycles in a row)
  a_write_first :
  assert property (pbf_cell_wr_valid |-> pbf_cell_wr_grant);
  a_write_bursts :
  assert property (pbf_cell_wr_valid [* 4] |-> 1'b0);
  for (genvar c = 0; c < 4; c++) begin : g_wait
    a_read_wait :
    assert property ((req_valid[c] && !req_ready[c]) [* 16] |-> 1'b0);

    // Reads never reach a cell still waiting in the write buffers
    a_no_read_of_pending :
    assert property (req_valid[c] && req_ready[c] |->
        !(pbf_pend_full[0] && pbf_req_cell[c*CELL_W+:CELL_W] == pbf_pend_cell[0+:CELL_W]) &&
        !(pbf_pend_full[1] && pbf_req_cell[c*CELL_W+:CELL_W] == pbf_pend_cell[CELL_W+:CELL_W]));
  end

  // The previous frame is in the banks when the next one starts
  a_frame_switch :
  assert property (wr_fire && !active |-> pbf_pend_full == 2'b00 || ($onehot(
      pbf_pend_full
  ) && pbf_cell_wr_grant));

  // Own accounting: pending reservation, frame in progress, cells in use
  logic pend_valid;
  logic [5:0] pend_left;
  logic active;
  logic [5:0] act_left;
  logic [CELL_W:0] in_use;
  logic [13:0] frame_bytes;
  logic [CELLS-1:0] owned;
  logic [CELL_W:0] reserved;

  assign reserved = (pend_valid ? (CELL_W + 1)'(pend_left) : '0) +
      (active ? (CELL_W + 1)'(act_left) : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid <= 1'b0;
      pend_left <= '0;
      active <= 1'b0;
      act_left <= '0;
      in_use <= '0;
      frame_bytes <= '0;
      owned <= '0;
    end else begin
      if (rsv_fire) begin
        pend_valid <= 1'b1;
        pend_left  <= rsv_cells - 6'd1;
      end else if (wr_fire && !active) begin
        pend_valid <= 1'b0;
      end
      if (wr_fire) begin
        active <= !wr_last;
        frame_bytes <= (active ? frame_bytes : '0) + 14'(wr_bytes);
        // The first beat never takes a cell, and a cell beyond the
        // reservation leaves the count at zero
        if (!active) act_left <= pend_left;
        else if (take && act_left != '0) act_left <= act_left - 6'd1;
      end
      in_use <= in_use + (CELL_W + 1)'(pbf_pop) - (CELL_W + 1)'(pbf_push && init_done);
      if (pbf_pop) owned[pbf_head_cell] <= 1'b1;
      if (pbf_push && init_done) owned[pbf_push_cell] <= 1'b0;
    end
  end

  // No cell lost or duplicated
  a_pop_free_cell :
  assert property (pbf_pop |-> !owned[pbf_head_cell]);
  a_push_owned_cell :
  assert property (pbf_push && init_done |-> owned[pbf_push_cell]);
  a_push_new_cell :
  assert property (pbf_push && !init_done |-> !owned[pbf_push_cell]);
  a_cells_conserved :
  assert property (init_done |-> pbf_free_count + in_use == (CELL_W + 1)'(CELLS));
  a_avail_count :
  assert property (init_done |-> pbf_avail + reserved == pbf_free_count);

  // Reservations of other frames are never used: a frame longer than its
  // reservation takes a cell only from the available count
  a_take_beyond :
  assert property (take && (active ? act_left : pend_left) == '0 |-> pbf_avail != '0);
  a_avail_bound :
  assert property (pbf_avail <= (CELL_W + 1)'(CELLS));

  // Cut-through progress never runs ahead of the beats
  a_cur_behind :
  assert property (cur_active && active |-> cur_bytes <= frame_bytes);
  a_cur_final :
  assert property ($fell(cur_active) |-> cur_bytes == frame_bytes);
  a_cur_monotonic :
  assert property (cur_active && $past(
      cur_active
  ) && cur_handle == $past(
      cur_handle
  ) |-> cur_bytes >= $past(
      cur_bytes
  ));

endmodule

bind mw_pbf mw_pbf_chk #(
    .CELLS (CELLS),
    .CELL_W(CELL_W)
) u_pbf_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .rsv_valid        (rsv_valid),
    .rsv_ready        (rsv_ready),
    .rsv_cells        (rsv_cells),
    .rsv_reinj        (rsv_reinj),
    .rsv_handle       (rsv_handle),
    .wr_valid         (wr_valid),
    .wr_ready         (wr_ready),
    .wr_last          (wr_last),
    .wr_bytes         (wr_bytes),
    .cur_handle       (cur_handle),
    .cur_bytes        (cur_bytes),
    .cur_active       (cur_active),
    .req_valid        (pbf_req_valid),
    .req_ready        (pbf_req_ready),
    .rsp_valid        (pbf_rsp_valid),
    .egr_free_valid   (egr_free_valid),
    .egr_free_ready   (egr_free_ready),
    .egr_free_cells   (egr_free_cells),
    .hold_free_valid  (hold_free_valid),
    .hold_free_ready  (hold_free_ready),
    .hold_free_cells  (hold_free_cells),
    .init_done        (init_done),
    .pbf_pop          (pbf_pop),
    .pbf_head_cell    (pbf_head_cell),
    .pbf_push         (pbf_push),
    .pbf_push_cell    (pbf_push_cell),
    .pbf_free_count   (pbf_free_count),
    .pbf_avail        (pbf_avail),
    .pbf_cell_wr_valid(pbf_cell_wr_valid),
    .pbf_cell_wr_grant(pbf_cell_wr_grant),
    .pbf_pend_full    (pbf_pend_full),
    .pbf_pend_cell    (pbf_pend_cell),
    .pbf_req_cell     (pbf_req_cell)
);
