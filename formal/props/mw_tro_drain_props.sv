// Proof harness of mw_tro_drain: one drain entry per slot, and a MARK and END pair per drain
// on the channel, with no message lost
module mw_tro_drain_props #(
    parameter integer DRAINS = 4,
    parameter integer SLOT_W = 3
) (
    input wire clk,
    input wire rst_n,
    input wire [SLOT_W-1:0] key_slot,
    input wire [SLOT_W-1:0] q_slot,
    input wire q_in_flight,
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
      .draining   (draining),
      .free_found (free_found),
      .left_at    (),
      .skip       (),
      .timeout    (),
      .queue_go   (),
      .drain_go   (drain_go),
      .drain_new  (drain_new),
      .drain_end  (drain_end),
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
    end
  end

  // Messages owed to the channel, and whether the followed slot drains as the channel says
  wire [1:0] msg_in = pass + drain_new + drain_end;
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
