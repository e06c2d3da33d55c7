// Decision register: the lookup's results for the handler table, one cycle after stage 2
//
// Stage 2 writes the set row, the slot information and the park entry at its decision, but
// its results for the handler table are registered here and applied one cycle later. The
// lookup keeps the next operation other than an END while a result that decisions read is
// held, so the next decision always sees the table with this one applied.
module mw_flw_decision (
    clk,
    rst_n,
    s2_alloc_valid,
    s2_alloc_handler,
    s2_alloc_bucket_a,
    s2_alloc_bucket_b,
    s2_alloc_fingerprint,
    s2_alloc_slot,
    s2_alloc_epoch,
    s2_alloc_key,
    s2_alloc_slot_ready,
    s2_drain_alloc_valid,
    s2_drain_hold_valid,
    s2_drain_release_valid,
    s2_drain_handler,
    s2_drain_slot,
    s2_flush_insert_valid,
    s2_flush_insert_take,
    s2_flush_insert_slot,
    s2_flush_insert_ready,
    s2_age_result_valid,
    s2_age_result_handler,
    s2_age_result_cached,
    s2_age_result_evict,
    s2_inv_done_valid,
    s2_inv_done_handler,
    alloc_valid,
    alloc_handler,
    alloc_bucket_a,
    alloc_bucket_b,
    alloc_fingerprint,
    alloc_slot,
    alloc_epoch,
    alloc_key,
    alloc_slot_ready,
    drain_alloc_valid,
    drain_hold_valid,
    drain_release_valid,
    drain_handler,
    drain_slot,
    flush_insert_valid,
    flush_insert_take,
    flush_insert_slot,
    flush_insert_ready,
    age_result_valid,
    age_result_handler,
    age_result_cached,
    age_result_evict,
    inv_done_valid,
    inv_done_handler,
    held
);
  parameter integer HANDLERS = 64;

  `include "mw_stream.vh"
  `include "mw_ctx.vh"

  localparam integer H_W = (HANDLERS > 1) ? $clog2(HANDLERS) : 1;
  localparam integer IX_W = REC_FLOW_W;
  localparam integer BKT_W = IX_W - 2;
  localparam integer FP_W = 32;

  input wire clk;
  input wire rst_n;
  input wire s2_alloc_valid;
  input wire [H_W-1:0] s2_alloc_handler;
  input wire [BKT_W-1:0] s2_alloc_bucket_a;
  input wire [BKT_W-1:0] s2_alloc_bucket_b;
  input wire [FP_W-1:0] s2_alloc_fingerprint;
  input wire [REC_SLOT_W-1:0] s2_alloc_slot;
  input wire [EPOCH_W-1:0] s2_alloc_epoch;
  input wire [KEY_W-1:0] s2_alloc_key;
  input wire s2_alloc_slot_ready;
  input wire s2_drain_alloc_valid;
  input wire s2_drain_hold_valid;
  input wire s2_drain_release_valid;
  input wire [H_W-1:0] s2_drain_handler;
  input wire [REC_SLOT_W-1:0] s2_drain_slot;
  input wire s2_flush_insert_valid;
  input wire s2_flush_insert_take;
  input wire [REC_SLOT_W-1:0] s2_flush_insert_slot;
  input wire s2_flush_insert_ready;
  input wire s2_age_result_valid;
  input wire [H_W-1:0] s2_age_result_handler;
  input wire s2_age_result_cached;
  input wire s2_age_result_evict;
  input wire s2_inv_done_valid;
  input wire [H_W-1:0] s2_inv_done_handler;
  output reg alloc_valid;
  output reg [H_W-1:0] alloc_handler;
  output reg [BKT_W-1:0] alloc_bucket_a;
  output reg [BKT_W-1:0] alloc_bucket_b;
  output reg [FP_W-1:0] alloc_fingerprint;
  output reg [REC_SLOT_W-1:0] alloc_slot;
  output reg [EPOCH_W-1:0] alloc_epoch;
  output reg [KEY_W-1:0] alloc_key;
  output reg alloc_slot_ready;
  output reg drain_alloc_valid;
  output reg drain_hold_valid;
  output reg drain_release_valid;
  output reg [H_W-1:0] drain_handler;
  output reg [REC_SLOT_W-1:0] drain_slot;
  output reg flush_insert_valid;
  output reg flush_insert_take;
  output reg [REC_SLOT_W-1:0] flush_insert_slot;
  output reg flush_insert_ready;
  output reg age_result_valid;
  output reg [H_W-1:0] age_result_handler;
  output reg age_result_cached;
  output reg age_result_evict;
  output reg inv_done_valid;
  output reg [H_W-1:0] inv_done_handler;
  output wire held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_valid <= 1'b0;
      drain_alloc_valid <= 1'b0;
      drain_hold_valid <= 1'b0;
      drain_release_valid <= 1'b0;
      flush_insert_valid <= 1'b0;
      age_result_valid <= 1'b0;
      inv_done_valid <= 1'b0;
    end else begin
      alloc_valid <= s2_alloc_valid;
      drain_alloc_valid <= s2_drain_alloc_valid;
      drain_hold_valid <= s2_drain_hold_valid;
      drain_release_valid <= s2_drain_release_valid;
      flush_insert_valid <= s2_flush_insert_valid;
      age_result_valid <= s2_age_result_valid;
      inv_done_valid <= s2_inv_done_valid;
    end
  end

  // Data registers qualified by the valid bits
  always @(posedge clk) begin
    alloc_handler <= s2_alloc_handler;
    alloc_bucket_a <= s2_alloc_bucket_a;
    alloc_bucket_b <= s2_alloc_bucket_b;
    alloc_fingerprint <= s2_alloc_fingerprint;
    alloc_slot <= s2_alloc_slot;
    alloc_epoch <= s2_alloc_epoch;
    alloc_key <= s2_alloc_key;
    alloc_slot_ready <= s2_alloc_slot_ready;
    drain_handler <= s2_drain_handler;
    drain_slot <= s2_drain_slot;
    flush_insert_take <= s2_flush_insert_take;
    flush_insert_slot <= s2_flush_insert_slot;
    flush_insert_ready <= s2_flush_insert_ready;
    age_result_handler <= s2_age_result_handler;
    age_result_cached <= s2_age_result_cached;
    age_result_evict <= s2_age_result_evict;
    inv_done_handler <= s2_inv_done_handler;
  end

  // Aging and invalidation results change only their own handler's phase, which no decision
  // reads, so they let the next operation pass
  assign held = alloc_valid || drain_alloc_valid || drain_hold_valid || drain_release_valid ||
      flush_insert_valid;

endmodule
