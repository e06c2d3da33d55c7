// Phase decode and scheduler of the miss handlers
//
// A handler whose phase can make progress requests a turn. One handler is picked per cycle
// (round-robin) and acts in the next, and it is not picked again until its phase has moved
// on. The status bits that the lookup pipeline and the park buffer read are decoded here.
module mw_flw_sched (
    clk,
    rst_n,
    active,
    phase_flat,
    wait_done,
    todo_any,
    slot_ready,
    dir_write_out,
    inv_done,
    age,
    flush,
    flush_none,
    reloc_busy,
    move_busy,
    rdq_room,
    dir_write_valid,
    insert_loading,
    insert_next,
    pev_discard_any,
    copy_busy,
    copy_loading,
    fill_valid,
    fill_loading,
    fill_next,
    fill_token,
    fill_handler,
    fill_has_set,
    stage_done_valid,
    stage_done_handler,
    handler_fail,
    handler_replay,
    handler_done,
    handler_draining,
    handler_inv_req,
    handler_filling,
    age_find,
    act_valid,
    act,
    act_grant
);
  parameter integer HANDLERS = 64;

  `include "mw_stream.vh"

  localparam integer H = HANDLERS;
  localparam integer H_W = (HANDLERS > 1) ? $clog2(HANDLERS) : 1;
  localparam integer IX_W = REC_FLOW_W;

  `include "mw_ctx.vh"
  `include "mw_flw_defs.vh"

  input wire clk;
  input wire rst_n;

  // Handler fields
  input wire [H-1:0] active;
  input wire [H*PH_W-1:0] phase_flat;
  input wire [H-1:0] wait_done;
  input wire [H-1:0] todo_any;
  input wire [H-1:0] slot_ready;
  input wire [H-1:0] dir_write_out;
  input wire [H-1:0] inv_done;
  input wire [H-1:0] age;
  input wire [H-1:0] flush;
  input wire [H-1:0] flush_none;

  // Shared resources
  input wire reloc_busy;
  input wire move_busy;
  input wire rdq_room;
  input wire dir_write_valid;
  input wire insert_loading;
  input wire insert_next;
  input wire pev_discard_any;
  input wire copy_busy;
  input wire copy_loading;
  input wire fill_valid;
  input wire fill_loading;
  input wire fill_next;

  // Staging entries of the set lines
  input wire fill_token;
  input wire [H_W-1:0] fill_handler;
  input wire fill_has_set;
  input wire stage_done_valid;
  input wire [5:0] stage_done_handler;

  // Status
  output wire [H-1:0] handler_fail;
  output wire [H-1:0] handler_replay;
  output wire [H-1:0] handler_done;
  output wire [H-1:0] handler_draining;
  output wire [H-1:0] handler_inv_req;
  output wire [H-1:0] handler_filling;
  output reg [H-1:0] age_find;

  output reg act_valid;
  output reg [H_W-1:0] act;
  output reg [H-1:0] act_grant;

  genvar g;
  generate
    for (g = 0; g < H; g = g + 1) begin : g_status
      wire [PH_W-1:0] phase = phase_flat[g*PH_W+:PH_W];
      assign handler_fail[g] = (phase == PH_FAIL) || (phase == PH_FAIL_DISPATCH);
      assign handler_replay[g] = (phase == PH_DISPATCH) || (phase == PH_FAIL_DISPATCH);
      assign handler_done[g] = handler_replay[g] && !dir_write_out[g];
      assign handler_draining[g] = (phase == PH_DRAIN);
      assign handler_inv_req[g] = (phase == PH_FAIL) && slot_ready[g] && !inv_done[g];
      // Its way's slot information still names the victim. Visits and flush handlers
      // before their insert are on no way, and their slot register means nothing there.
      assign handler_filling[g] = active[g] && !age[g] && !handler_replay[g] && !handler_draining[g] &&
          (!flush[g] || (!flush_none[g] && ((phase == PH_READY) || (phase == PH_FILL))));
    end
  endgenerate

  integer i0;
  always @* begin
    for (i0 = 0; i0 < H; i0 = i0 + 1) begin
      age_find[i0] = active[i0] && ((age[i0] && ((phase_flat[i0*PH_W+:PH_W] == PH_AGE_FIND) ||
                                                 (phase_flat[i0*PH_W+:PH_W] == PH_MOVE_FIND))) ||
                                    (phase_flat[i0*PH_W+:PH_W] == PH_RELOC_PROBE));
    end
  end

  // A handler's staging entry is busy from a FILL with set lines until mw_rul has taken
  // them. Without this a reused handler could overwrite lines that a FILL still in the
  // stream has not read yet.
  reg [H-1:0] stage_busy;
  integer i9;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_busy <= {H{1'b0}};
    end else begin
      for (i9 = 0; i9 < H; i9 = i9 + 1) begin
        if (fill_token && fill_handler == i9[H_W-1:0] && fill_has_set) begin
          stage_busy[i9] <= 1'b1;
        end else if (stage_done_valid && stage_done_handler == i9[5:0]) begin
          stage_busy[i9] <= 1'b0;
        end
      end
    end
  end

  // Requests
  reg [H-1:0] request;
  integer i1;
  always @* begin
    for (i1 = 0; i1 < H; i1 = i1 + 1) begin
      request[i1] = 1'b0;
      if (active[i1]) begin
        case (phase_flat[i1*PH_W+:PH_W])
          PH_WAIT: request[i1] = wait_done[i1];
          PH_DIR_A, PH_DIR_B, PH_CTX_REQ, PH_RELOC_DIR: request[i1] = rdq_room;
          PH_SET_REQ: request[i1] = rdq_room && !stage_busy[i1];
          PH_EVAL, PH_CTX_DONE, PH_STASH: request[i1] = 1'b1;
          PH_INSERT: request[i1] = !dir_write_valid && !insert_loading && !insert_next;
          PH_AGE_NEXT: request[i1] = todo_any[i1] || !pev_discard_any;
          PH_MOVE_SEARCH: request[i1] = !move_busy;
          PH_RELOC_PICK: request[i1] = 1'b1;
          PH_MOVE_COPY, PH_RELOC_COPY:
          request[i1] = !copy_busy && !copy_loading && !pev_discard_any;
          PH_RELOC_WAIT: request[i1] = !reloc_busy;
          PH_RELOC_LINE: request[i1] = !dir_write_valid && !insert_loading && !insert_next;
          PH_AGE_WRITE:
          request[i1] = !dir_write_valid && !insert_loading && !insert_next && !pev_discard_any;
          PH_READY: request[i1] = slot_ready[i1] && !fill_valid && !fill_loading && !fill_next;
          default: request[i1] = 1'b0;
        endcase
      end
    end
    if (act_valid) begin
      request = request & ~act_grant;
    end
  end

  wire [H-1:0] grant;
  wire pick_valid;
  wire [H_W-1:0] pick;

  mw_arb_rr #(
      .N(H)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (request),
      .advance(1'b1),
      .grant  (grant)
  );

  mw_ffs #(
      .N    (H),
      .IDX_W(H_W)
  ) u_grant_ffs (
      .vec  (grant),
      .found(pick_valid),
      .index(pick)
  );

  // The acting handler as an index and one-hot, handler 0 while none acts
  localparam [H-1:0] FIRST_HANDLER = 1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_valid <= 1'b0;
      act <= {H_W{1'b0}};
      act_grant <= FIRST_HANDLER;
    end else begin
      act_valid <= pick_valid;
      act <= pick;
      act_grant <= pick_valid ? grant : FIRST_HANDLER;
    end
  end

endmodule
