// Aging visits and move-back of the miss handlers
//
// A visit handler walks the valid ways of its bucket, lowest first, and sends one AGE
// operation per way into the lookup pipeline. The ways to clear collect in candidate bits 7:4.
// The first freed way may then take a stash flow whose other bucket is the visited one: the
// stash entry is found, its context checked and copied, and one move runs at a time. A stash
// flow that must stay sends the visit on to the next entry of its bucket.
module mw_flw_visit (
    clk,
    rst_n,
    act_valid,
    act,
    act_age_next,
    act_age_write,
    act_move_search,
    act_move_copy,
    act_ctx_req,
    act_ctx_done,
    act_age,
    act_error,
    act_pev_hit,
    act_candidates,
    act_bucket_a,
    act_has_todo,
    act_has_freed,
    act_freed_way,
    act_move_tried,
    act_age_idle,
    act_move_ok,
    visit_take,
    free_index,
    age_find,
    age_pick_valid,
    age_pick,
    age_op_take,
    age_result_valid,
    age_result_handler,
    age_result_cached,
    beat_visit,
    rsp,
    beat_idle,
    beat_movable,
    way_read,
    clear_read,
    way_line,
    way_loading,
    way_loading_handler,
    way_loading_way,
    way_slot,
    move_search,
    move_found_valid,
    move_found_handler,
    move_found_hit,
    move_found_entry,
    move_found_set,
    move_found_flow,
    move_slot,
    move_busy,
    moving,
    copy_read,
    copy_reloc,
    copy_reloc_flow,
    copy_loading,
    copy_handler,
    copy_flow,
    b_dir_valid,
    b_dir_handler,
    b_dir_dispatch,
    stash_free_valid,
    table_size
);
  parameter integer SLOTS = 8192;
  parameter integer HANDLERS = 64;
  parameter integer STASH_ENTRIES = 256;
  parameter integer MOVE_BACK = 1;

  `include "mw_stream.vh"
  `include "mw_ctx.vh"
  `include "mw_mem_if.vh"

  localparam integer H = HANDLERS;
  localparam integer IX_W = REC_FLOW_W;

  `include "mw_flw_defs.vh"

  localparam integer H_W = (HANDLERS > 1) ? $clog2(HANDLERS) : 1;
  localparam integer SET_W = $clog2(SLOTS / 4);
  localparam integer BKT_W = IX_W - 2;
  localparam integer LINE_W = DIR_LINE_W;
  localparam integer S_W = (STASH_ENTRIES > 1) ? $clog2(STASH_ENTRIES) : 1;

  input wire clk;
  input wire rst_n;

  // Acting handler and its phase
  input wire act_valid;
  input wire [H_W-1:0] act;
  input wire act_age_next;
  input wire act_age_write;
  input wire act_move_search;
  input wire act_move_copy;
  input wire act_ctx_req;
  input wire act_ctx_done;
  input wire act_age;
  input wire act_error;
  input wire act_pev_hit;
  input wire [7:0] act_candidates;
  input wire [BKT_W-1:0] act_bucket_a;
  output wire act_has_todo;
  wire [1:0] act_todo;
  output wire act_has_freed;
  output wire [1:0] act_freed_way;
  output wire act_move_tried;
  output wire act_age_idle;
  output wire act_move_ok;

  // Visits and AGE operations
  input wire visit_take;
  input wire [H_W-1:0] free_index;
  input wire [H-1:0] age_find;
  output wire age_pick_valid;
  output wire [H_W-1:0] age_pick;
  input wire age_op_take;
  input wire age_result_valid;
  input wire [H_W-1:0] age_result_handler;
  input wire age_result_cached;
  input wire beat_visit;
  input wire [H_W-1:0] rsp;
  input wire beat_idle;
  input wire beat_movable;

  // Ways of the visited line
  output wire way_read;
  output wire clear_read;
  input wire [LINE_W-1:0] way_line;
  output reg way_loading;
  output reg [H_W-1:0] way_loading_handler;
  output reg [1:0] way_loading_way;
  output wire [REC_SLOT_W-1:0] way_slot;

  // Move-back
  output wire move_search;
  input wire move_found_valid;
  input wire [H_W-1:0] move_found_handler;
  input wire move_found_hit;
  input wire [S_W-1:0] move_found_entry;
  input wire [SET_W-1:0] move_found_set;
  output wire [IX_W-1:0] move_found_flow;
  output wire [REC_SLOT_W-1:0] move_slot;
  output reg move_busy;
  output reg [H-1:0] moving;
  output wire copy_read;
  input wire copy_reloc;
  input wire [IX_W-1:0] copy_reloc_flow;
  output reg copy_loading;
  output reg [H_W-1:0] copy_handler;
  output reg [IX_W-1:0] copy_flow;
  input wire b_dir_valid;
  input wire [H_W-1:0] b_dir_handler;
  input wire b_dir_dispatch;
  output wire stash_free_valid;
  input wire [IX_W:0] table_size;

  reg [H-1:0] age_out;
  reg [H-1:0] age_idle;
  reg [H-1:0] move_tried;
  reg [H-1:0] move_ok;

  assign act_move_tried = move_tried[act];
  assign act_age_idle = age_idle[act];
  assign act_move_ok = move_ok[act];

  // AGE operation of the lowest handler with a way to look up
  mw_ffs #(
      .N    (H),
      .IDX_W(H_W)
  ) u_age_ffs (
      .vec  (age_find & ~age_out),
      .found(age_pick_valid),
      .index(age_pick)
  );

  mw_ffs #(
      .N    (4),
      .IDX_W(2)
  ) u_todo_ffs (
      .vec  (act_candidates[3:0]),
      .found(act_has_todo),
      .index(act_todo)
  );

  assign way_read   = act_age_next && act_has_todo;
  assign clear_read = act_age_write && act_has_freed;

  // Move-back: the first freed way takes the stash flow, one move at a time in the unit
  mw_ffs #(
      .N    (4),
      .IDX_W(2)
  ) u_freed_ffs (
      .vec  (act_candidates[7:4]),
      .found(act_has_freed),
      .index(act_freed_way)
  );

  assign move_search = act_move_search && !move_busy;
  // Stash indices fit in a flow index, so the top bit of this sum is zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire [IX_W:0] move_found_wide = table_size + {{(IX_W + 1 - S_W) {1'b0}}, move_found_entry};
  /* verilator lint_on UNUSEDSIGNAL */
  assign move_found_flow = move_found_wide[IX_W-1:0];
  // Zero extension of the set to a slot number, upper bits unused
  /* verilator lint_off UNUSEDSIGNAL */
  wire [REC_SLOT_W+SET_W+1:0] move_slot_wide = {{REC_SLOT_W{1'b0}}, move_found_set, 2'b00};
  /* verilator lint_on UNUSEDSIGNAL */
  assign move_slot = move_slot_wide[REC_SLOT_W-1:0];
  // A relocation copies its resident's context the same way
  assign copy_read = (act_move_copy && act_has_freed) || copy_reloc;
  wire move_abandon = (age_result_valid && moving[age_result_handler] && age_result_cached) ||
      (act_valid && moving[act] && act_ctx_req && act_pev_hit) ||
      (act_valid && moving[act] && act_ctx_done && (act_error || !move_ok[act])) ||
      (act_valid && moving[act] && act_move_copy && !act_has_freed);
  assign stash_free_valid = b_dir_valid && moving[b_dir_handler] && b_dir_dispatch;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_loading <= 1'b0;
      copy_handler <= {H_W{1'b0}};
      copy_flow <= {IX_W{1'b0}};
    end else begin
      copy_loading <= copy_read;
      copy_handler <= act;
      copy_flow <= copy_reloc ? copy_reloc_flow : {act_bucket_a, act_freed_way};
    end
  end

  // Set of the way being looked up
  wire [SET_W-1:0] way_set = way_line[way_loading_way*DIR_WAY_W+DIR_WAY_SET_LSB+:SET_W];
  // Zero extension of the set to a slot number, upper bits unused
  /* verilator lint_off UNUSEDSIGNAL */
  wire [REC_SLOT_W+SET_W+1:0] way_slot_wide = {{REC_SLOT_W{1'b0}}, way_set, 2'b00};
  /* verilator lint_on UNUSEDSIGNAL */
  assign way_slot = way_slot_wide[REC_SLOT_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      way_loading <= 1'b0;
      way_loading_handler <= {H_W{1'b0}};
      way_loading_way <= 2'd0;
    end else begin
      way_loading <= way_read;
      way_loading_handler <= act;
      way_loading_way <= act_todo;
    end
  end

  // Visit and move state. Every way out of a move lets the next one start.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_out <= {H{1'b0}};
      age_idle <= {H{1'b0}};
      moving <= {H{1'b0}};
      move_tried <= {H{1'b0}};
      move_ok <= {H{1'b0}};
      move_busy <= 1'b0;
    end else begin
      if (visit_take) begin
        age_out[free_index] <= 1'b0;
        moving[free_index] <= 1'b0;
        move_tried[free_index] <= (MOVE_BACK == 0);
      end

      // A stash flow kept in place lets the visit search on
      if (act_ctx_req && act_pev_hit && act_age && moving[act]) begin
        moving[act] <= 1'b0;
        move_tried[act] <= 1'b0;
      end
      if (move_search) begin
        move_tried[act] <= 1'b1;
      end
      if (act_move_copy && !act_has_freed) begin
        moving[act] <= 1'b0;
      end
      if (act_ctx_done && act_age && moving[act] && !(!act_error && move_ok[act])) begin
        moving[act] <= 1'b0;
        move_tried[act] <= 1'b0;
      end

      if (beat_visit) begin
        age_idle[rsp] <= beat_idle;
        move_ok[rsp]  <= beat_movable;
      end

      if (move_search) begin
        move_busy <= 1'b1;
      end
      if (move_found_valid && move_found_hit) begin
        moving[move_found_handler] <= 1'b1;
      end
      if (stash_free_valid) begin
        moving[b_dir_handler] <= 1'b0;
      end
      if ((move_found_valid && !move_found_hit) || stash_free_valid || move_abandon) begin
        move_busy <= 1'b0;
      end
      if (age_op_take) begin
        age_out[age_pick] <= 1'b1;
      end
      if (age_result_valid) begin
        age_out[age_result_handler] <= 1'b0;
        if (moving[age_result_handler] && age_result_cached) begin
          moving[age_result_handler] <= 1'b0;
          move_tried[age_result_handler] <= 1'b0;
        end
      end
    end
  end

endmodule
