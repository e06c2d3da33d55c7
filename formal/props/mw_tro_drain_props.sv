// Proof harness of mw_tro_drain: one drain entry per slot, a MARK and END pair per drain
// on the channel with no message lost, and lost frames counted down within the entry's count
module mw_tro_drain_props #(
    parameter integer DRAINS = 4,
    parameter integer SLOT_W = 3,
    parameter integer DR_W   = (DRAINS > 1) ? $clog2(DRAINS) : 1
) (
    input wire clk,
    input wire rst_n,
    input wire [SLOT_W-1:0] key_slot,
    input wire [SLOT_W-1:0] q_slot,
    input wire q_in_flight,
    input wire stage_valid,
    input wire stage_msg,
    input wire defer_up,
    input wire defer_done,
    input wire step,
    input wire end_reinj,
    input wire want,
    input wire skip_set,
    input wire skip_clear,
    input wire timeout_set,
    input wire [SLOT_W-1:0] start_slot,
    input wire [2:0] order_cnt,
    input wire rij_room,
    input wire pass,
    input wire [SLOT_W-1:0] pass_slot,
    input wire [1:0] mark_free,
    input wire lost_valid,
    input wire [DR_W-1:0] lost_entry,
    input wire lost_kept,
    input wire [SLOT_W-1:0] followed
);

  `include "mw_stream.vh"

  wire draining;
  wire free_found;
  wire drain_go;
  wire drain_new;
  wire drain_end;
  wire msg_busy;
  wire drain_valid;
  wire [DRAIN_KIND_W-1:0] drain_kind;
  wire [REC_SLOT_W-1:0] drain_slot;

  /* verilator lint_off PINCONNECTEMPTY */
  mw_tro_drain #(
      .DRAINS(DRAINS),
      .SLOT_W(SLOT_W)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .key_slot   (key_slot),
      .q_slot     (q_slot),
      .q_in_flight(q_in_flight),
      .stage_valid(stage_valid),
      .stage_msg  (stage_msg),
      .defer_up   (defer_up),
      .defer_done (defer_done),
      .step       (step),
      .end_reinj  (end_reinj),
      .want       (want),
      .skip_set   (skip_set),
      .skip_clear (skip_clear),
      .timeout_set(timeout_set),
      .start_slot (start_slot),
      .start_flow ({REC_FLOW_W{1'b0}}),
      .order_cnt  (order_cnt),
      .rij_room   (rij_room),
      .pass       (pass),
      .pass_slot  ({{(REC_SLOT_W - SLOT_W) {1'b0}}, pass_slot}),
      .pass_flow  ({REC_FLOW_W{1'b0}}),
      .mark_free  (mark_free),
      .lost_valid (lost_valid),
      .lost_entry (lost_entry),
      .lost_kept  (lost_kept),
      .draining   (draining),
      .free_found (free_found),
      .left_at    (),
      .skip       (),
      .timeout    (),
      .queue_go   (),
      .drain_go   (drain_go),
      .drain_new  (drain_new),
      .drain_end  (drain_end),
      .drain_at   (),
      .msg_busy   (msg_busy),
      .drain_valid(drain_valid),
      .drain_kind (drain_kind),
      .drain_slot (drain_slot),
      .drain_flow ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @* if (!started) assume (!rst_n);

  integer k;
  reg [SLOT_W-1:0] followed_q;
  always @(posedge clk) followed_q <= followed;

  // mw_tro starts and steps a drain for the slot it looks up, and holds its next END or FLUSH while
  // the second message of the last one waits
  always @* begin
    if (started) begin
      assume (followed == followed_q);
      if (want || step) assume (key_slot == start_slot);
      if (msg_busy) assume (!pass && !want && !step);
      // mw_flw reports only marks it has been sent
      assume ({2'd0, mark_free} <= dut.marks_out);
      // Every step, start, deferral and message comes from a record in stage 3, and the
      // steps and messages from an END or FLUSH there
      if (step || want || pass) assume (stage_valid && stage_msg);
      if (defer_up || defer_done || skip_clear) assume (stage_valid);
      // A frame lost at re-injection is one that its busy entry still counts, and a
      // re-injected END is not one of them
      if (lost_valid) assume (dut.dr_busy[lost_entry]);
      for (k = 0; k < DRAINS; k = k + 1) begin
        assume ({1'b0, dut.dr_lost[k]} + {4'd0, lost_valid && lost_entry == k[DR_W-1:0]} +
            {4'd0, step && end_reinj && draining && dut.dr_at == k[DR_W-1:0]} <= {1'b0, dut.dr_left[k]});
      end
    end
  end

  // Messages owed to the channel, and whether the followed slot drains as the channel says
  wire [2:0] msg_in = {2'd0, pass} + {2'd0, drain_new} + {2'd0, drain_end} + {2'd0, dut.dr_lost_end};
  reg [2:0] owed;
  reg chan_draining;
  wire followed_msg = drain_valid && (drain_slot == {{(REC_SLOT_W - SLOT_W) {1'b0}}, followed});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed <= 3'd0;
      chan_draining <= 1'b0;
    end else begin
      owed <= owed + msg_in - drain_valid;
      if (followed_msg && drain_kind == DRAIN_MARK) chan_draining <= 1'b1;
      if (followed_msg && drain_kind == DRAIN_END) chan_draining <= 1'b0;
    end
  end

  integer i;
  integer j;

  always @* begin
    if (started && rst_n) begin
      // one entry per slot, and a new drain only in a free entry
      for (i = 0; i < DRAINS; i = i + 1) begin
        for (j = i + 1; j < DRAINS; j = j + 1) begin
          assert (!(dut.dr_busy[i] && dut.dr_busy[j] && dut.dr_slot[i] == dut.dr_slot[j]));
        end
      end
      if (drain_new) assert (free_found);

      // no more marks outstanding than drain entries
      assert (dut.marks_out <= DRAINS);
      if (drain_new) assert (dut.marks_out < DRAINS);

      // MARK and END of a slot alternate on the channel, starting with MARK
      if (followed_msg && drain_kind == DRAIN_MARK) assert (!chan_draining);
      if (followed_msg && drain_kind == DRAIN_END) assert (chan_draining);

      // every message goes out within two cycles
      assert (owed <= 3'd2);
      if (owed != 3'd0) assert (drain_valid);

      // a lost frame is counted within its entry, and its END takes an idle channel
      for (i = 0; i < DRAINS; i = i + 1) begin
        assert (dut.dr_lost[i] <= dut.dr_left[i]);
        if (!dut.dr_busy[i]) assert (dut.dr_lost[i] == 4'd0);
      end
      if (dut.dr_lost_go) assert (!(stage_valid && dut.dr_hit[dut.dr_lost_at]));
      if (dut.dr_lost_end) assert (!pass && !drain_new && !drain_end && !dut.msg_held);
    end
  end

  // Lemmas for induction: the messages owed sit in the output and held registers, and the
  // table agrees with the channel once those are out
  reg followed_busy;
  wire [REC_SLOT_W-1:0] followed_rec = {{(REC_SLOT_W - SLOT_W) {1'b0}}, followed};
  wire out_mark = followed_msg && drain_kind == DRAIN_MARK;
  wire out_end = followed_msg && drain_kind == DRAIN_END;
  wire held_end = dut.msg_held && dut.msg_held_kind == DRAIN_END && dut.msg_held_slot == followed_rec;

  always @* begin
    followed_busy = 1'b0;
    for (i = 0; i < DRAINS; i = i + 1) begin
      if (dut.dr_busy[i] && dut.dr_slot[i] == followed) followed_busy = 1'b1;
    end
  end

  always @* begin
    if (started && rst_n) begin
      assert (owed == {2'd0, drain_valid} + {2'd0, dut.msg_held});
      if (dut.msg_held) assert (drain_valid && dut.msg_held_kind != DRAIN_MARK);
      if (held_end) assert (!out_mark && !out_end && chan_draining);
      assert (followed_busy == ((chan_draining && !out_end && !held_end) || out_mark));
    end
  end

endmodule
