// In-flight table: slots with STARTs between the lookup and mw_tro's decision
//
// We count, per slot, the STARTs that left mw_flw with that slot and whose DRAIN_PASS has not
// come back yet. Only a few slots are in flight at a time, so the counts sit in a small table
// searched by slot, and a slot with a count is never a victim. The table is looked up for the
// four ways of the set at the decision stage.
module mw_flw_inflight (
    clk,
    rst_n,
    inc_valid,
    inc_slot,
    inc_ready,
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
  localparam [CNT_W-1:0] CNT_ONE = 1;

  input wire clk;
  input wire rst_n;

  // A START leaves with its slot
  input wire inc_valid;
  input wire [SLOT_W-1:0] inc_slot;
  output wire inc_ready;

  // DRAIN_PASS from mw_tro
  input wire dec_valid;
  input wire [SLOT_W-1:0] dec_slot;

  // Ways of one set with STARTs in flight
  input wire [SET_W-1:0] query_set;
  output reg [3:0] busy;

  // A decrement for a slot not in the table, for the checker
  output wire dec_unknown;

  reg [ENTRIES-1:0] used;
  reg [SLOT_W-1:0] slot[0:ENTRIES-1];
  reg [CNT_W-1:0] count[0:ENTRIES-1];

  // Entry search
  reg [ENTRIES-1:0] inc_match;
  reg [ENTRIES-1:0] dec_match;

  integer i1;
  always @* begin
    busy = 4'd0;
    for (i1 = 0; i1 < ENTRIES; i1 = i1 + 1) begin
      inc_match[i1] = used[i1] && (slot[i1] == inc_slot);
      dec_match[i1] = used[i1] && (slot[i1] == dec_slot);
      if (used[i1] && (slot[i1][SLOT_W-1:2] == query_set)) begin
        busy[slot[i1][1:0]] = 1'b1;
      end
    end
  end

  wire inc_hit;
  wire [E_W-1:0] inc_entry;
  wire dec_hit;
  wire [E_W-1:0] dec_entry;
  wire free_any;
  wire [E_W-1:0] free_entry;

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

  assign inc_ready   = inc_hit || free_any;
  assign dec_unknown = dec_valid && !dec_hit;

  // Count update. An increment and a decrement of one entry cancel.
  wire inc_take = inc_valid && inc_ready;
  wire [E_W-1:0] inc_at = inc_hit ? inc_entry : free_entry;
  wire same = inc_take && dec_valid && dec_hit && inc_hit && (inc_entry == dec_entry);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used <= {ENTRIES{1'b0}};
    end else begin
      if (dec_valid && dec_hit && !same && (count[dec_entry] == CNT_ONE)) begin
        used[dec_entry] <= 1'b0;
      end
      if (inc_take && !inc_hit) begin
        used[inc_at] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (dec_valid && dec_hit && !same) begin
      count[dec_entry] <= count[dec_entry] - CNT_ONE;
    end
    if (inc_take && !same) begin
      count[inc_at] <= inc_hit ? count[inc_at] + CNT_ONE : CNT_ONE;
    end
    if (inc_take && !inc_hit) begin
      slot[inc_at] <= inc_slot;
    end
  end

endmodule
