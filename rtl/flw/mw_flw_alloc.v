// Handler allocation: the free handler, the handlers held back for drain marks, the bucket
// waits of a new handler and the FLUSH and aging takes
//
// A miss or drain mark takes the handler that the lookup chose one cycle earlier, through the
// decision register. A FLUSH request or an aging visit takes the lowest free handler in a
// cycle without such an allocation and without a relocation claim test, and only while the
// lookup's decision stage cannot choose the same one. The new handler waits for every older handler that still holds one of its
// buckets, and the buckets of a handler are released here.
module mw_flw_alloc (
    clk,
    rst_n,
    active,
    released,
    dir_write_out,
    phase_flat,
    bucket_a_flat,
    bucket_b_flat,
    reloc_wait,
    third_valid,
    third_owner,
    third_bucket,
    release_valid,
    release_handler,
    fill_sent,
    fill_sent_handler,
    b_dir_valid,
    b_dir_handler,
    alloc_valid,
    alloc_bucket_a,
    alloc_bucket_b,
    drain_alloc_valid,
    alloc_near,
    reloc_test,
    flush_alloc_req,
    flush_alloc_flow,
    table_size,
    flush_entry_valid,
    flush_entry_bucket,
    flush_entry_bucket_b,
    visit_req,
    visit_bucket,
    free_any,
    free_index,
    spare,
    release_now,
    alloc_wait,
    new_bucket_a,
    new_bucket_b,
    flush_alloc_take,
    flush_entry_index,
    flush_owner,
    flush_stash,
    flush_stash_found,
    visit_take,
    visit_skip
);
  parameter integer HANDLERS = 64;
  parameter integer STASH_ENTRIES = 256;
  parameter integer MARK_HANDLERS = 4;

  `include "mw_stream.vh"
  `include "mw_ctx.vh"

  localparam integer H = HANDLERS;
  localparam integer H_W = (HANDLERS > 1) ? $clog2(HANDLERS) : 1;
  localparam integer IX_W = REC_FLOW_W;
  localparam integer BKT_W = IX_W - 2;

  `include "mw_flw_defs.vh"

  localparam integer S_W = (STASH_ENTRIES > 1) ? $clog2(STASH_ENTRIES) : 1;
  localparam [IX_W:0] STASH_COUNT = STASH_ENTRIES[IX_W:0];
  localparam [H_W:0] RESERVE = MARK_HANDLERS[H_W:0];

  input wire clk;
  input wire rst_n;
  input wire [H-1:0] active;
  input wire [H-1:0] released;
  input wire [H-1:0] dir_write_out;
  input wire [H*PH_W-1:0] phase_flat;
  input wire [H*BKT_W-1:0] bucket_a_flat;
  input wire [H*BKT_W-1:0] bucket_b_flat;
  input wire [H-1:0] reloc_wait;
  input wire third_valid;
  input wire [H_W-1:0] third_owner;
  input wire [BKT_W-1:0] third_bucket;
  input wire release_valid;
  input wire [H_W-1:0] release_handler;
  input wire fill_sent;
  input wire [H_W-1:0] fill_sent_handler;
  input wire b_dir_valid;
  input wire [H_W-1:0] b_dir_handler;
  input wire alloc_valid;
  input wire [BKT_W-1:0] alloc_bucket_a;
  input wire [BKT_W-1:0] alloc_bucket_b;
  input wire drain_alloc_valid;
  input wire alloc_near;
  input wire reloc_test;
  input wire flush_alloc_req;
  input wire [IX_W-1:0] flush_alloc_flow;
  input wire [IX_W:0] table_size;
  input wire flush_entry_valid;
  input wire [BKT_W-1:0] flush_entry_bucket;
  input wire [BKT_W-1:0] flush_entry_bucket_b;
  input wire visit_req;
  input wire [BKT_W-1:0] visit_bucket;
  output wire free_any;
  output wire [H_W-1:0] free_index;
  output wire spare;
  output reg [H-1:0] release_now;
  output reg [H-1:0] alloc_wait;
  output wire [BKT_W-1:0] new_bucket_a;
  output wire [BKT_W-1:0] new_bucket_b;
  output wire flush_alloc_take;
  output wire [S_W-1:0] flush_entry_index;
  output reg [H_W-1:0] flush_owner;
  output reg flush_stash;
  output reg flush_stash_found;
  output wire visit_take;
  output wire visit_skip;

  mw_ffs #(
      .N    (H),
      .IDX_W(H_W)
  ) u_free_ffs (
      .vec  (~active),
      .found(free_any),
      .index(free_index)
  );

  // Handlers held back for drain marks. Misses, visits and FLUSH requests take a handler only
  // while more than MARK_HANDLERS are free, and a mark may take the last ones. The count is
  // registered, so it is taken from this cycle's table less this cycle's allocation, and the
  // allocation waiting in the decision register is subtracted when the count is used.
  reg [H_W:0] free_count;
  integer i0;
  always @* begin
    free_count = {(H_W + 1) {1'b0}};
    for (i0 = 0; i0 < H; i0 = i0 + 1) begin
      free_count = free_count + {{H_W{1'b0}}, !active[i0]};
    end
  end

  wire alloc_now = alloc_valid || drain_alloc_valid || flush_alloc_take || visit_take;
  wire [H_W+1:0] need_once = {1'b0, RESERVE} + {{(H_W + 1) {1'b0}}, alloc_now};
  wire [H_W+1:0] need_twice = need_once + {{(H_W + 1) {1'b0}}, 1'b1};
  reg spare_once;
  reg spare_twice;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spare_once  <= 1'b0;
      spare_twice <= 1'b0;
    end else begin
      spare_once  <= ({1'b0, free_count} > need_once);
      spare_twice <= ({1'b0, free_count} > need_twice);
    end
  end

  assign spare = (alloc_valid || drain_alloc_valid) ? spare_twice : spare_once;

  // Buckets are released at the FILL once the directory write is acknowledged, and at free
  integer i1;
  always @* begin
    for (i1 = 0; i1 < H; i1 = i1 + 1) begin
      release_now[i1] = 1'b0;
      if (active[i1] && !released[i1]) begin
        if (release_valid && (release_handler == i1[H_W-1:0])) begin
          release_now[i1] = 1'b1;
        end
        if (fill_sent && (fill_sent_handler == i1[H_W-1:0]) && !dir_write_out[i1]) begin
          release_now[i1] = 1'b1;
        end
        if (b_dir_valid && (b_dir_handler == i1[H_W-1:0]) &&
            ((phase_flat[i1*PH_W+:PH_W] == PH_DISPATCH) || (phase_flat[i1*PH_W+:PH_W] == PH_DRAIN)))
        begin
          release_now[i1] = 1'b1;
        end
      end
    end
  end

  // A FLUSH owns one bucket: the flow index over four, or bucket A of a stash entry. The
  // request's flow is held while it waits, so its place in the table is decoded into
  // registers, and the take waits for the first cycle in which they show this request.
  reg flush_known;
  reg flush_in_stash;
  reg flush_in_range;
  reg [S_W-1:0] flush_stash_index;
  wire [IX_W:0] flush_offset = {1'b0, flush_alloc_flow} - table_size;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_known <= 1'b0;
      flush_in_stash <= 1'b0;
      flush_in_range <= 1'b0;
      flush_stash_index <= {S_W{1'b0}};
    end else begin
      flush_known <= flush_alloc_req && !flush_alloc_take;
      flush_in_stash <= ({1'b0, flush_alloc_flow} >= table_size);
      flush_in_range <= (flush_offset < STASH_COUNT);
      flush_stash_index <= flush_offset[S_W-1:0];
    end
  end

  wire flush_stash_ok = flush_in_stash && flush_in_range && flush_entry_valid;
  wire [BKT_W-1:0] flush_bucket = !flush_in_stash ? flush_alloc_flow[IX_W-1:2] :
      flush_stash_ok ? flush_entry_bucket : {BKT_W{1'b0}};
  wire [BKT_W-1:0] flush_bucket_b = flush_stash_ok ? flush_entry_bucket_b : flush_bucket;
  assign flush_entry_index = flush_stash_index;

  // Holders of the visited bucket, compared with the handler table directly so that the
  // visit's take does not sit behind the new bucket mux. The take also counts a holder that
  // releases in this cycle, which keeps the B response inputs off the take, and the visit
  // then waits a cycle instead of skipping.
  reg [H-1:0] visit_match;
  reg visit_held;
  reg visit_busy;
  integer i3;
  always @* begin
    visit_held = 1'b0;
    visit_busy = 1'b0;
    for (i3 = 0; i3 < H; i3 = i3 + 1) begin
      visit_match[i3] = active[i3] && !released[i3] &&
          ((bucket_a_flat[i3*BKT_W+:BKT_W] == visit_bucket) ||
           (bucket_b_flat[i3*BKT_W+:BKT_W] == visit_bucket));
      if (visit_match[i3]) begin
        visit_held = 1'b1;
      end
      if (visit_match[i3] && !release_now[i3]) begin
        visit_busy = 1'b1;
      end
    end
    if (third_valid && (third_bucket == visit_bucket) && active[third_owner] &&
        !released[third_owner]) begin
      visit_held = 1'b1;
      if (!release_now[third_owner]) begin
        visit_busy = 1'b1;
      end
    end
  end

  // Takes of FLUSH requests and visits. Both stand aside in the cycle of a relocation claim
  // test, which then only has to count the miss in the decision register.
  assign flush_alloc_take = flush_alloc_req && flush_known && spare && !alloc_valid &&
      !drain_alloc_valid && !alloc_near && !reloc_test;
  wire other_alloc = alloc_valid || drain_alloc_valid || flush_alloc_take;
  assign visit_take = visit_req && spare && !other_alloc && !alloc_near && !reloc_test &&
      !visit_held;
  assign visit_skip = visit_req && !other_alloc && visit_busy;

  // The buckets follow the request, not the take. A visit can only take while no known FLUSH
  // request is waiting, so every take still gets its own buckets.
  wire flush_pending = flush_alloc_req && flush_known;
  assign new_bucket_a = alloc_valid ? alloc_bucket_a : flush_pending ? flush_bucket : visit_bucket;
  assign new_bucket_b = alloc_valid ? alloc_bucket_b : flush_pending ? flush_bucket_b :
      visit_bucket;

  // Older handlers holding one of the new handler's buckets
  reg [BKT_W-1:0] held_a;
  reg [BKT_W-1:0] held_b;
  integer i2;
  always @* begin
    for (i2 = 0; i2 < H; i2 = i2 + 1) begin
      held_a = bucket_a_flat[i2*BKT_W+:BKT_W];
      held_b = bucket_b_flat[i2*BKT_W+:BKT_W];
      alloc_wait[i2] = active[i2] && !released[i2] && !release_now[i2] &&
          ((held_a == new_bucket_a) || (held_b == new_bucket_a) || (held_a == new_bucket_b) ||
           (held_b == new_bucket_b) || reloc_wait[i2]);
    end
  end

  // The FLUSH request in service and its handler
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_owner <= {H_W{1'b0}};
      flush_stash <= 1'b0;
      flush_stash_found <= 1'b0;
    end else if (flush_alloc_take) begin
      flush_owner <= free_index;
      flush_stash <= flush_in_stash;
      flush_stash_found <= flush_stash_ok;
    end
  end

endmodule
