// Formal properties of mw_tro's drain table, decision channel and held-flow indices, as
// concurrent SVA

// One file holds the checkers of mw_tro's blocks.
/* verilator lint_off DECLFILENAME */

module mw_formal_tro_chk #(
    parameter int DRAINS = 4,
    parameter int SLOT_W = 13,
    parameter int DR_W   = 2
) (
    input logic              clk,
    input logic              rst_n,
    input logic [SLOT_W-1:0] key_slot,
    input logic [SLOT_W-1:0] start_slot,
    input logic              step,
    input logic              want,
    input logic              pass,
    input logic              free_found,
    input logic              drain_new,
    input logic              drain_end,
    input logic              lost_end,
    input logic              lost_go,
    input logic [  DR_W-1:0] lost_at,
    input logic              lost_valid,
    input logic [  DR_W-1:0] lost_entry,
    input logic              stage_valid,
    input logic [DRAINS-1:0] dr_hit,
    input logic              msg_held,
    input logic              msg_busy,
    input logic              drain_valid,
    input logic [       1:0] drain_kind,
    input logic [      12:0] drain_slot,
    input logic [DRAINS-1:0] dr_busy,
    input logic [SLOT_W-1:0] dr_slot    [DRAINS],
    input logic [       3:0] dr_left    [DRAINS],
    input logic [       3:0] dr_lost    [DRAINS]
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  localparam logic [1:0] KindMark = 2'd1;
  localparam logic [1:0] KindEnd = 2'd2;

  logic [2:0] owed;
  logic [8191:0] chan_draining;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed <= '0;
      chan_draining <= '0;
    end else begin
      owed <= owed + 3'(pass) + 3'(drain_new) + 3'(drain_end) + 3'(lost_end) - 3'(drain_valid);
      if (drain_valid && drain_kind == KindMark) chan_draining[drain_slot] <= 1'b1;
      if (drain_valid && drain_kind == KindEnd) chan_draining[drain_slot] <= 1'b0;
    end
  end

  // Rules of mw_tro around the table
  a_fml_key_is_start :
  assert property (want || step |-> key_slot == start_slot);
  a_fml_msg_hold :
  assert property (msg_busy |-> !pass && !want && !step);

  // One entry per slot, and a new drain only in a free entry
  for (genvar i = 0; i < DRAINS; i++) begin : g_entry
    for (genvar j = i + 1; j < DRAINS; j++) begin : g_other
      a_fml_one_entry :
      assert property (!(dr_busy[i] && dr_busy[j] && dr_slot[i] == dr_slot[j]));
    end
  end
  a_fml_new_free :
  assert property (drain_new |-> free_found);

  // A lost frame is one the entry still counts, and it is counted down while
  // stage 3 leaves the entry alone. Its END takes an idle channel.
  for (genvar i = 0; i < DRAINS; i++) begin : g_lost
    a_fml_lost_counted :
    assert property (dr_lost[i] <= dr_left[i] && (dr_busy[i] || dr_lost[i] == 4'd0));
  end
  a_fml_lost_busy :
  assert property (lost_valid |-> dr_busy[lost_entry]);
  a_fml_lost_apart :
  assert property (lost_go |-> !(stage_valid && dr_hit[lost_at]));
  a_fml_lost_end_idle :
  assert property (lost_end |-> lost_go && !pass && !drain_new && !drain_end && !msg_held);

  // MARK and END of a slot alternate on the channel, starting with MARK
  a_fml_mark_once :
  assert property (drain_valid && drain_kind == KindMark |-> !chan_draining[drain_slot]);
  a_fml_end_marked :
  assert property (drain_valid && drain_kind == KindEnd |-> chan_draining[drain_slot]);

  // Every message goes out within two cycles
  a_fml_owed :
  assert property (owed <= 3'd2 && (owed == '0 || drain_valid));

endmodule

bind mw_tro_drain mw_formal_tro_chk #(
    .DRAINS(DRAINS),
    .SLOT_W(SLOT_W),
    .DR_W  (DR_W)
) u_formal_tro_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .key_slot   (key_slot),
    .start_slot (start_slot),
    .step       (step),
    .want       (want),
    .pass       (pass),
    .free_found (free_found),
    .drain_new  (drain_new),
    .drain_end  (drain_end),
    .lost_end   (dr_lost_end),
    .lost_go    (dr_lost_go),
    .lost_at    (dr_lost_at),
    .lost_valid (lost_valid),
    .lost_entry (lost_entry),
    .stage_valid(stage_valid),
    .dr_hit     (dr_hit),
    .msg_held   (msg_held),
    .msg_busy   (msg_busy),
    .drain_valid(drain_valid),
    .drain_kind (drain_kind),
    .drain_slot (drain_slot),
    .dr_busy    (dr_busy),
    .dr_slot    (dr_slot),
    .dr_left    (dr_left),
    .dr_lost    (dr_lost)
);

// A held-flow index is never owned by two flows, and never lost
module mw_formal_tro_alloc_chk #(
    parameter int FLOWS   = 16384,
    parameter int INDEX_W = 14
) (
    input logic               clk,
    input logic               rst_n,
    input logic               offer_valid,
    input logic [INDEX_W-1:0] offer_index,
    input logic               offer_fresh,
    input logic [  INDEX_W:0] fresh,
    input logic               take,
    input logic               take_fresh,
    input logic               give_valid,
    input logic [INDEX_W-1:0] give_index,
    input logic [  INDEX_W:0] ret_count
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic owned[1 << INDEX_W];
  logic [INDEX_W+1:0] in_use;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int f = 0; f < (1 << INDEX_W); f++) owned[f] <= 1'b0;
      in_use <= '0;
    end else begin
      if (take) owned[offer_index] <= 1'b1;
      if (give_valid) owned[give_index] <= 1'b0;
      in_use <= in_use + (INDEX_W + 2)'(take) - (INDEX_W + 2)'(give_valid);
    end
  end

  // Rules of mw_tro: it takes the offer it latched, and gives back only an owned index
  a_fml_take_offer :
  assert property (take |-> offer_valid && take_fresh == offer_fresh);
  a_fml_give_owned :
  assert property (give_valid |-> owned[give_index] && !(take && give_index == offer_index));

  a_fml_take_free :
  assert property (take |-> !owned[offer_index]);
  a_fml_conserve :
  assert property ((INDEX_W + 2)'(FLOWS) - (INDEX_W + 2)'(fresh) + (INDEX_W + 2)'(ret_count) + in_use ==
      (INDEX_W + 2)'(FLOWS));
  a_fml_offer :
  assert property (in_use < (INDEX_W + 2)'(FLOWS) |-> offer_valid);

endmodule

bind mw_tro_alloc mw_formal_tro_alloc_chk #(
    .FLOWS  (FLOWS),
    .INDEX_W(INDEX_W)
) u_formal_tro_alloc_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .offer_valid(offer_valid),
    .offer_index(offer_index),
    .offer_fresh(offer_fresh),
    .fresh      (fresh),
    .take       (take),
    .take_fresh (take_fresh),
    .give_valid (give_valid),
    .give_index (give_index),
    .ret_count  (ret_count)
);
