// Relocation unit of the miss handlers
//
// One handler at a time owns the unit. It tries the ways of its lines A and B in order, and
// a way whose flow records another bucket O that no other handler holds or waits for becomes
// the try: O is the owner's third bucket until line O has been written with the moved flow or
// the try fails. The owner never waits for O, and every handler allocated while O is taken
// waits for the owner.
module mw_flw_reloc (
    clk,
    rst_n,
    start_valid,
    start_handler,
    cand_valid,
    cand_recorded,
    cand_other,
    cand_fp,
    cand_set,
    next_valid,
    line_ok,
    line_free,
    done_valid,
    act,
    owner_bucket_a,
    owner_bucket_b,
    owner_one_line,
    handler_hold,
    handler_bucket_a,
    handler_bucket_b,
    alloc_valid,
    alloc_bucket_a,
    alloc_bucket_b,
    new_bucket_a,
    new_bucket_b,
    busy,
    owner,
    index,
    claim,
    claim_ok,
    last,
    bucket,
    from,
    fp,
    set,
    free,
    slot,
    act_owns,
    wait_vec
);
  parameter integer SLOTS = 8192;
  parameter integer HANDLERS = 64;

  `include "mw_stream.vh"

  localparam integer H = HANDLERS;
  localparam integer H_W = (HANDLERS > 1) ? $clog2(HANDLERS) : 1;
  localparam integer SET_W = $clog2(SLOTS / 4);
  localparam integer IX_W = REC_FLOW_W;
  localparam integer BKT_W = IX_W - 2;
  localparam integer FP_W = 32;

  input wire clk;
  input wire rst_n;

  // Owner's turns and results
  input wire start_valid;
  input wire [H_W-1:0] start_handler;
  input wire cand_valid;
  input wire cand_recorded;
  input wire [BKT_W-1:0] cand_other;
  input wire [FP_W-1:0] cand_fp;
  input wire [SET_W-1:0] cand_set;
  input wire next_valid;
  input wire line_ok;
  input wire [1:0] line_free;
  input wire done_valid;
  input wire [H_W-1:0] act;

  // Buckets of the owner and of every handler that holds its buckets
  input wire [BKT_W-1:0] owner_bucket_a;
  input wire [BKT_W-1:0] owner_bucket_b;
  input wire owner_one_line;
  input wire [H-1:0] handler_hold;
  input wire [H*BKT_W-1:0] handler_bucket_a;
  input wire [H*BKT_W-1:0] handler_bucket_b;
  input wire alloc_valid;
  input wire [BKT_W-1:0] alloc_bucket_a;
  input wire [BKT_W-1:0] alloc_bucket_b;
  input wire [BKT_W-1:0] new_bucket_a;
  input wire [BKT_W-1:0] new_bucket_b;

  // State of the try
  output reg busy;
  output reg [H_W-1:0] owner;
  output reg [2:0] index;
  output reg claim;
  output wire claim_ok;
  output wire last;
  output reg [BKT_W-1:0] bucket;
  output wire [BKT_W-1:0] from;
  output reg [FP_W-1:0] fp;
  output reg [SET_W-1:0] set;
  output reg [1:0] free;
  output wire [REC_SLOT_W-1:0] slot;
  output wire act_owns;
  output reg [H-1:0] wait_vec;

  assign from = index[2] ? owner_bucket_b : owner_bucket_a;
  assign last = (index == (owner_one_line ? 3'd3 : 3'd7));
  assign act_owns = claim && (owner == act);

  // The candidate's other bucket is taken when a handler holds it or a miss in the decision
  // register names it. FLUSH and aging takes wait out the candidate's cycle, and a holder
  // that releases in this cycle still counts, so the test reads registers only.
  reg taken;
  integer i0;
  always @* begin
    taken = alloc_valid && ((alloc_bucket_a == cand_other) || (alloc_bucket_b == cand_other));
    for (i0 = 0; i0 < H; i0 = i0 + 1) begin
      if (handler_hold[i0] && ((handler_bucket_a[i0*BKT_W+:BKT_W] == cand_other) ||
                               (handler_bucket_b[i0*BKT_W+:BKT_W] == cand_other))) begin
        taken = 1'b1;
      end
    end
  end

  assign claim_ok = cand_recorded && !taken && (cand_other != owner_bucket_a) &&
      (cand_other != owner_bucket_b);

  // A new handler that names the taken bucket waits for the owner
  integer i1;
  always @* begin
    for (i1 = 0; i1 < H; i1 = i1 + 1) begin
      wait_vec[i1] = claim && (owner == i1[H_W-1:0]) &&
          ((bucket == new_bucket_a) || (bucket == new_bucket_b));
    end
  end

  // Zero extension of the moving flow's set to a slot number, upper bits unused
  /* verilator lint_off UNUSEDSIGNAL */
  wire [REC_SLOT_W+SET_W+1:0] slot_wide = {{REC_SLOT_W{1'b0}}, set, 2'b00};
  /* verilator lint_on UNUSEDSIGNAL */
  assign slot = slot_wide[REC_SLOT_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      owner <= {H_W{1'b0}};
      index <= 3'd0;
      claim <= 1'b0;
      bucket <= {BKT_W{1'b0}};
      fp <= {FP_W{1'b0}};
      set <= {SET_W{1'b0}};
      free <= 2'd0;
    end else begin
      if (start_valid) begin
        busy  <= 1'b1;
        owner <= start_handler;
        index <= 3'd0;
      end
      if (cand_valid && claim_ok) begin
        claim  <= 1'b1;
        bucket <= cand_other;
        fp     <= cand_fp;
        set    <= cand_set;
      end

      // A failed try gives the bucket back, and after the last way the unit is free
      if (next_valid) begin
        claim <= 1'b0;
        if (last) begin
          busy <= 1'b0;
        end else begin
          index <= index + 3'd1;
        end
      end
      if (line_ok) begin
        free <= line_free;
      end
      if (done_valid) begin
        busy  <= 1'b0;
        claim <= 1'b0;
      end
    end
  end

endmodule
