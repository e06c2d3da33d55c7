// In-flight table: slots with STARTs or FLUSH records between mw_flw and mw_tro's decision
//
// We count, per slot, the STARTs and FLUSH records that left mw_flw with that slot and whose
// DRAIN_PASS has not come back yet. Only a few slots are in flight at a time, so the counts sit
// in a small table searched by slot, and a slot with a count is never a victim. The table is
// looked up for the four ways of the set at the decision stage. Port A counts STARTs and the
// FLUSH records of flows found cached, port B the FLUSH record sent after a flush handler's
// FILL, and both may count in one cycle.
module mw_flw_inflight (
    clk,
    rst_n,
    inc_valid,
    inc_slot,
    inc_ready,
    flush_inc_valid,
    flush_inc_slot,
    flush_inc_ready,
    dec_valid,
    dec_slot,
    query_set,
    busy,
    dec_unknown
);
  parameter integer SLOTS = 8192;
  parameter integer ENTRIES = 32;

  localparam integer SLOT_W = $clog2(SLOTS);
  localparam integer SET_W = SLOT_W - 2;
  localparam integer E_W = $clog2(ENTRIES);
  localparam integer CNT_W = 6;

  input wire clk;
  input wire rst_n;

  // Port A: a START or a found FLUSH leaves with its slot
  input wire inc_valid;
  input wire [SLOT_W-1:0] inc_slot;
  output wire inc_ready;

  // Port B: a FLUSH record leaves after its handler's FILL
  input wire flush_inc_valid;
  input wire [SLOT_W-1:0] flush_inc_slot;
  output wire flush_inc_ready;

  // DRAIN_PASS from mw_tro
  input wire dec_valid;
  input wire [SLOT_W-1:0] dec_slot;

  // Ways of one set with records in flight
  input wire [SET_W-1:0] query_set;
  output reg [3:0] busy;

  // A decrement for a slot not in the table, for the checker
  output wire dec_unknown;

  reg [ENTRIES-1:0] used;
  reg [SLOT_W-1:0] slot[0:ENTRIES-1];
  reg [CNT_W-1:0] count[0:ENTRIES-1];

  // Entry search. Port A also finds its set in every entry and then picks the way, because
  // the way of a FLUSH find arrives late, from the slot information compare of stage 3.
  reg [ENTRIES-1:0] inc_match;
  reg [ENTRIES-1:0] flush_match;
  reg [ENTRIES-1:0] dec_match;
  reg [3:0] inc_way_hit;

  integer i1;
  always @* begin
    busy = 4'd0;
    inc_way_hit = 4'd0;
    for (i1 = 0; i1 < ENTRIES; i1 = i1 + 1) begin
      if (used[i1] && (slot[i1][SLOT_W-1:2] == inc_slot[SLOT_W-1:2])) begin
        inc_way_hit[slot[i1][1:0]] = 1'b1;
      end
      inc_match[i1]   = used[i1] && (slot[i1] == inc_slot);
      flush_match[i1] = used[i1] && (slot[i1] == flush_inc_slot);
      dec_match[i1]   = used[i1] && (slot[i1] == dec_slot);
      if (used[i1] && (slot[i1][SLOT_W-1:2] == query_set)) begin
        busy[slot[i1][1:0]] = 1'b1;
      end
    end
  end

  wire inc_hit;
  wire [E_W-1:0] inc_entry;
  wire flush_hit;
  wire [E_W-1:0] flush_entry;
  wire dec_hit;
  wire [E_W-1:0] dec_entry;
  wire free_any;
  wire [E_W-1:0] free_entry;
  wire free_second_any;
  wire [E_W-1:0] free_second;

  mw_ffs #(
      .N    (ENTRIES),
      .IDX_W(E_W)
  ) u_inc_ffs (
      .vec  (inc_match),
      .found(inc_hit),
      .index(inc_entry)
  );

  mw_ffs #(
      .N    (ENTRIES),
      .IDX_W(E_W)
  ) u_flush_ffs (
      .vec  (flush_match),
      .found(flush_hit),
      .index(flush_entry)
  );

  mw_ffs #(
      .N    (ENTRIES),
      .IDX_W(E_W)
  ) u_dec_ffs (
      .vec  (dec_match),
      .found(dec_hit),
      .index(dec_entry)
  );

  mw_ffs #(
      .N    (ENTRIES),
      .IDX_W(E_W)
  ) u_free_ffs (
      .vec  (~used),
      .found(free_any),
      .index(free_entry)
  );

  // Port B takes a new entry only while two are free, so it never needs port A's choice
  wire [ENTRIES-1:0] free_rest = ~used & ~({{(ENTRIES - 1) {1'b0}}, 1'b1} << free_entry);

  mw_ffs #(
      .N    (ENTRIES),
      .IDX_W(E_W)
  ) u_free_second_ffs (
      .vec  (free_rest),
      .found(free_second_any),
      .index(free_second)
  );

  assign inc_ready = inc_way_hit[inc_slot[1:0]] || free_any;
  assign flush_inc_ready = flush_hit || free_second_any;
  assign dec_unknown = dec_valid && !dec_hit;

  // Both ports may name one slot that has no entry yet, and then share port A's new entry
  wire inc_take = inc_valid && inc_ready;
  wire flush_take = flush_inc_valid && flush_inc_ready;
  wire [E_W-1:0] inc_at = inc_hit ? inc_entry : free_entry;
  wire flush_join = inc_take && !inc_hit && !flush_hit && (inc_slot == flush_inc_slot);
  wire [E_W-1:0] flush_at = flush_hit ? flush_entry : (flush_join ? free_entry : free_second);

  // Count update: each entry adds its increments and takes off its decrement
  reg [CNT_W-1:0] count_next[0:ENTRIES-1];
  reg [ENTRIES-1:0] count_change;

  integer i2;
  always @* begin
    for (i2 = 0; i2 < ENTRIES; i2 = i2 + 1) begin
      count_next[i2] = (used[i2] ? count[i2] : {CNT_W{1'b0}}) +
          {{(CNT_W - 1) {1'b0}}, inc_take && (inc_at == i2[E_W-1:0])} +
          {{(CNT_W - 1) {1'b0}}, flush_take && (flush_at == i2[E_W-1:0])} -
          {{(CNT_W - 1) {1'b0}}, dec_valid && dec_hit && (dec_entry == i2[E_W-1:0])};
      count_change[i2] = (inc_take && (inc_at == i2[E_W-1:0])) ||
          (flush_take && (flush_at == i2[E_W-1:0])) ||
          (dec_valid && dec_hit && (dec_entry == i2[E_W-1:0]));
    end
  end

  integer i3;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used <= {ENTRIES{1'b0}};
    end else begin
      for (i3 = 0; i3 < ENTRIES; i3 = i3 + 1) begin
        if (count_change[i3]) begin
          used[i3] <= (count_next[i3] != {CNT_W{1'b0}});
        end
      end
    end
  end

  integer i4;
  always @(posedge clk) begin
    for (i4 = 0; i4 < ENTRIES; i4 = i4 + 1) begin
      if (count_change[i4]) begin
        count[i4] <= count_next[i4];
      end
    end
    if (inc_take && !inc_hit) begin
      slot[inc_at] <= inc_slot;
    end
    if (flush_take && !flush_hit && !flush_join) begin
      slot[flush_at] <= flush_inc_slot;
    end
  end

endmodule
