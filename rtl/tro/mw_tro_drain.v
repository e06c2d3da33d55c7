// Draining slots and the decision channel to mw_flw
//
// Each entry keeps a draining slot, the re-injected frames still to be decided
// and the packets of the slot waiting in the deferred queue. A drain takes an
// entry at the good END that starts it and gives it back at the END that
// leaves nothing to re-inject or release. A drain started by a hold timeout
// is marked, because its frames take the fail mode instead of being held
// again, and under fail open they are counted as gaps. An entry whose job
// ends with a split frame keeps that frame's sequence number and payload
// length to find its copy. A frame lost at re-injection is counted down from
// a pending count, in a cycle in which stage 3 does not touch the entry, and
// when that ends the drain its DRAIN_END takes a cycle in which the channel is
// idle. The channel sends one message a cycle, registered, in the order of the
// decisions.
module mw_tro_drain #(
    parameter integer DRAINS = 4,
    parameter integer SLOT_W = 13
) (
    clk,
    rst_n,
    key_slot,
    q_slot,
    q_in_flight,
    stage_valid,
    stage_msg,
    defer_up,
    defer_done,
    step,
    end_reinj,
    want,
    skip_set,
    skip_clear,
    timeout_set,
    mark_set,
    mark_key,
    copy_key,
    copy_done,
    start_slot,
    start_flow,
    order_cnt,
    rij_room,
    pass,
    pass_slot,
    pass_flow,
    mark_free,
    lost_valid,
    lost_entry,
    lost_kept,
    draining,
    free_found,
    left_at,
    skip,
    timeout,
    fail_open,
    copy,
    queue_go,
    drain_go,
    drain_new,
    drain_end,
    drain_at,
    msg_busy,
    drain_valid,
    drain_kind,
    drain_slot,
    drain_flow
);
  `include "mw_stream.vh"

  localparam integer DR_W = (DRAINS > 1) ? $clog2(DRAINS) : 1;
  localparam integer COPY_KEY_W = SEQ_W + ST_PAY_LEN_W;

  input wire clk;
  input wire rst_n;
  input wire [SLOT_W-1:0] key_slot;
  input wire [SLOT_W-1:0] q_slot;
  input wire q_in_flight;
  input wire stage_valid;
  input wire stage_msg;
  input wire defer_up;
  input wire defer_done;
  input wire step;
  input wire end_reinj;
  input wire want;
  input wire skip_set;
  input wire skip_clear;
  input wire timeout_set;
  input wire mark_set;
  input wire [COPY_KEY_W-1:0] mark_key;
  input wire [COPY_KEY_W-1:0] copy_key;
  input wire copy_done;
  input wire [SLOT_W-1:0] start_slot;
  input wire [REC_FLOW_W-1:0] start_flow;
  input wire [2:0] order_cnt;
  input wire rij_room;
  input wire pass;
  input wire [REC_SLOT_W-1:0] pass_slot;
  input wire [REC_FLOW_W-1:0] pass_flow;
  input wire [1:0] mark_free;
  input wire lost_valid;
  input wire [DR_W-1:0] lost_entry;
  input wire lost_kept;
  output wire draining;
  output reg free_found;
  output wire [3:0] left_at;
  output wire skip;
  output wire timeout;
  output wire fail_open;
  output reg copy;
  output wire queue_go;
  output wire drain_go;
  output wire drain_new;
  output wire drain_end;
  output wire [DR_W-1:0] drain_at;
  output wire msg_busy;
  output reg drain_valid;
  output reg [DRAIN_KIND_W-1:0] drain_kind;
  output reg [REC_SLOT_W-1:0] drain_slot;
  output reg [REC_FLOW_W-1:0] drain_flow;


  reg [DRAINS-1:0] dr_busy;
  reg [SLOT_W-1:0] dr_slot[0:DRAINS-1];
  reg [REC_FLOW_W-1:0] dr_flow[0:DRAINS-1];
  reg [3:0] dr_left[0:DRAINS-1];
  reg [3:0] dr_lost[0:DRAINS-1];
  reg [DRAINS-1:0] dr_lost_copy;
  reg [5:0] dr_defer[0:DRAINS-1];
  reg [DRAINS-1:0] dr_skip;
  reg [DRAINS-1:0] dr_timeout;
  reg [DRAINS-1:0] dr_open;
  reg [DRAINS-1:0] dr_hit;
  reg [DRAINS-1:0] dr_done;
  reg [DRAINS-1:0] dr_mark;
  reg [COPY_KEY_W-1:0] dr_key[0:DRAINS-1];
  reg [DR_W-1:0] dr_free;
  reg [DR_W-1:0] dr_at;
  reg dr_head_done;
  reg dr_lost_go;
  reg dr_lost_end;
  reg [DR_W-1:0] dr_lost_at;
  reg msg_held;

  // A pending loss waits while stage 3 holds a record of its slot, so it never
  // meets a step, a deferral or a queue release of the entry. Ending the drain
  // also needs a cycle without an END or FLUSH in stage 3 and without a held
  // message, because only then is the channel free.
  wire dr_chan_idle = !(stage_valid && stage_msg) && !msg_held;

  // Marks whose handler mw_flw has not freed yet. An ended drain's handler stays taken while
  // it releases its parked frames, so a new drain waits for that free as well as for an
  // entry, or its mark could find no handler held back for it.
  localparam integer MARKS_W = DR_W + 2;
  localparam [MARKS_W-1:0] MARKS_MAX = DRAINS[MARKS_W-1:0];
  reg [MARKS_W-1:0] marks_out;
  wire mark_room = (marks_out < MARKS_MAX);

  // Entry of the slot, a free entry, and whether the queue head may go
  always @* begin : drain_match
    integer i;
    free_found = 1'b0;
    dr_free = {DR_W{1'b0}};
    dr_at = {DR_W{1'b0}};
    dr_head_done = 1'b0;
    copy = 1'b0;
    dr_lost_go = 1'b0;
    dr_lost_end = 1'b0;
    dr_lost_at = {DR_W{1'b0}};
    for (i = 0; i < DRAINS; i = i + 1) begin
      dr_hit[i]  = dr_busy[i] && (dr_slot[i] == key_slot);
      dr_done[i] = dr_busy[i] && (dr_left[i] == 4'd0) && (dr_defer[i] != 6'd0);
      if (dr_hit[i]) begin
        dr_at = i[DR_W-1:0];
      end
      if (dr_hit[i] && dr_mark[i] && (dr_key[i] == copy_key)) begin
        copy = 1'b1;
      end
      if (dr_done[i] && (dr_slot[i] == q_slot)) begin
        dr_head_done = 1'b1;
      end
    end
    for (i = DRAINS - 1; i >= 0; i = i - 1) begin
      if (!dr_busy[i]) begin
        free_found = 1'b1;
        dr_free = i[DR_W-1:0];
      end
      if ((dr_lost[i] != 4'd0) && !(stage_valid && dr_hit[i]) &&
          (dr_chan_idle || (dr_left[i] != 4'd1) || (dr_defer[i] != 6'd0))) begin
        dr_lost_go  = 1'b1;
        dr_lost_end = (dr_left[i] == 4'd1) && (dr_defer[i] == 6'd0);
        dr_lost_at  = i[DR_W-1:0];
      end
    end
    if (!mark_room) begin
      free_found = 1'b0;
    end
  end

  assign draining  = |dr_hit;
  assign left_at   = dr_left[dr_at];
  assign skip      = draining && dr_skip[dr_at];
  assign timeout   = draining && dr_timeout[dr_at];
  assign fail_open = draining && dr_open[dr_at];

  // The queue gives out one packet at a time, and only when the head's drain
  // has nothing more to re-inject. Taking the next one before the last one's
  // END has been decided could let that END start a new drain behind it.
  assign queue_go  = dr_head_done && !q_in_flight;

  // Start at a good END or a timeout: the slot's own entry, else a free one
  assign drain_go  = want && rij_room && (draining || free_found);
  assign drain_new = drain_go && !draining;
  wire [DR_W-1:0] dr_new_at = draining ? dr_at : dr_free;
  assign drain_at = dr_new_at;
  wire dr_reinj_end = end_reinj && draining;

  // End at an END that leaves nothing to re-inject or release
  wire [3:0] dr_left_after = dr_left[dr_at] - {3'd0, dr_reinj_end};
  assign drain_end = step && draining && !drain_go && (dr_left_after == 4'd0) &&
      (dr_defer[dr_at] == 6'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marks_out <= {MARKS_W{1'b0}};
    end else begin
      marks_out <= marks_out + {{(DR_W + 1) {1'b0}}, drain_new} - {{DR_W{1'b0}}, mark_free};
    end
  end

  always @(posedge clk or negedge rst_n) begin : drain_update
    integer i;
    if (!rst_n) begin
      dr_busy <= {DRAINS{1'b0}};
      dr_skip <= {DRAINS{1'b0}};
      dr_timeout <= {DRAINS{1'b0}};
      dr_open <= {DRAINS{1'b0}};
      dr_mark <= {DRAINS{1'b0}};
      dr_lost_copy <= {DRAINS{1'b0}};
      for (i = 0; i < DRAINS; i = i + 1) begin
        dr_slot[i]  <= {SLOT_W{1'b0}};
        dr_left[i]  <= 4'd0;
        dr_lost[i]  <= 4'd0;
        dr_defer[i] <= 6'd0;
      end
    end else begin
      // Losses reported, and one applied a cycle. A lost kept frame is the
      // marked copy, so its mark goes when a loss of the entry is applied, and
      // a later frame with the same sequence number and length cannot take it.
      for (i = 0; i < DRAINS; i = i + 1) begin
        dr_lost[i] <= dr_lost[i] + {3'd0, lost_valid && (lost_entry == i[DR_W-1:0])} -
            {3'd0, dr_lost_go && (dr_lost_at == i[DR_W-1:0])};
        if (lost_valid && lost_kept && (lost_entry == i[DR_W-1:0])) begin
          dr_lost_copy[i] <= 1'b1;
        end else if (dr_lost_go && (dr_lost_at == i[DR_W-1:0])) begin
          dr_lost_copy[i] <= 1'b0;
        end
      end
      if (dr_lost_go) begin
        dr_left[dr_lost_at] <= dr_left[dr_lost_at] - 4'd1;
      end
      if (dr_lost_end || (dr_lost_go && dr_lost_copy[dr_lost_at])) begin
        dr_mark[dr_lost_at] <= 1'b0;
      end
      if (dr_lost_end) begin
        dr_busy[dr_lost_at] <= 1'b0;
      end

      // Deferred from mw_flw counts up, released and decided counts down
      if (defer_up) begin
        dr_defer[dr_at] <= dr_defer[dr_at] + 6'd1;
      end else if (defer_done) begin
        dr_defer[dr_at] <= dr_defer[dr_at] - 6'd1;
      end
      if (skip_clear && draining) begin
        dr_skip[dr_at] <= 1'b0;
      end
      if (drain_go && skip_set) begin
        dr_skip[dr_new_at] <= 1'b1;
      end
      if (drain_go) begin
        dr_timeout[dr_new_at] <= timeout_set;
        dr_open[dr_new_at] <= skip_set;
      end
      // Split frame ranked last in the job. Its copy comes back once, and
      // only a later split of that copy sets the mark again.
      if (drain_go && mark_set) begin
        dr_mark[dr_new_at] <= 1'b1;
      end else if (drain_new) begin
        dr_mark[dr_new_at] <= 1'b0;
      end else if (step && draining && (drain_end || copy_done)) begin
        dr_mark[dr_at] <= 1'b0;
      end
      if (drain_new) begin
        dr_busy[dr_new_at]  <= 1'b1;
        dr_slot[dr_new_at]  <= start_slot;
        dr_left[dr_new_at]  <= {1'b0, order_cnt};
        dr_defer[dr_new_at] <= 6'd0;
      end else if (step && draining) begin
        dr_left[dr_at] <= dr_left_after + (drain_go ? {1'b0, order_cnt} : 4'd0);
        if (drain_end) begin
          dr_busy[dr_at] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (drain_go && mark_set) begin
      dr_key[dr_new_at] <= mark_key;
    end
    if (drain_new) begin
      dr_flow[dr_new_at] <= start_flow;
    end
  end

  // Channel. An END sends its START's PASS after the MARK when it starts a
  // drain, and before the END when it ends one, so an END can have two
  // messages. The second waits a cycle in a register, and mw_tro holds its
  // next END or FLUSH meanwhile (msg_busy).
  wire [REC_SLOT_W-1:0] msg_start_slot = {{(REC_SLOT_W - SLOT_W) {1'b0}}, start_slot};
  wire [REC_SLOT_W-1:0] dr_lost_slot = {{(REC_SLOT_W - SLOT_W) {1'b0}}, dr_slot[dr_lost_at]};
  wire msg_two = pass && (drain_new || drain_end);
  reg [DRAIN_KIND_W-1:0] msg_held_kind;
  reg [REC_SLOT_W-1:0] msg_held_slot;
  reg [REC_FLOW_W-1:0] msg_held_flow;

  assign msg_busy = msg_held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_valid <= 1'b0;
      drain_kind <= DRAIN_PASS;
      drain_slot <= {REC_SLOT_W{1'b0}};
      drain_flow <= {REC_FLOW_W{1'b0}};
      msg_held <= 1'b0;
      msg_held_kind <= DRAIN_PASS;
      msg_held_slot <= {REC_SLOT_W{1'b0}};
      msg_held_flow <= {REC_FLOW_W{1'b0}};
    end else if (msg_held) begin
      drain_valid <= 1'b1;
      drain_kind <= msg_held_kind;
      drain_slot <= msg_held_slot;
      drain_flow <= msg_held_flow;
      msg_held <= 1'b0;
    end else begin
      // The END of a loss comes only while these are all idle, so its slot
      // and flow sit behind the stage-3 select
      drain_valid <= pass || drain_new || drain_end || dr_lost_end;
      drain_kind <= drain_new ? DRAIN_MARK : (pass ? DRAIN_PASS : DRAIN_END);
      drain_slot <= (pass && !drain_new) ? pass_slot : (dr_lost_end ? dr_lost_slot : msg_start_slot);
      drain_flow <= (pass && !drain_new) ? pass_flow : (dr_lost_end ? dr_flow[dr_lost_at] : start_flow);
      msg_held <= msg_two;
      msg_held_kind <= drain_new ? DRAIN_PASS : DRAIN_END;
      msg_held_slot <= drain_new ? pass_slot : msg_start_slot;
      msg_held_flow <= drain_new ? pass_flow : start_flow;
    end
  end

endmodule
