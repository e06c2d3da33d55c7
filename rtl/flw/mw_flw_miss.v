// Miss handlers, DRAM traffic and pending evictions of the flow table
//
// Every missing flow, FLUSH request and aging visit owns one handler, which waits for each
// older handler that still holds one of its buckets. A miss reads both directory lines, then
// the contexts whose fingerprint matches until the full key matches, or inserts the flow into
// the emptier bucket. One handler acts per cycle (round-robin), DRAM responses are taken as
// they arrive, and a context read waits while a write-back of the same flow has no B response.
// An aging visit looks each valid way up in the cache or in DRAM, clears the idle ones and may
// move a stash flow back into a freed way.
module mw_flw_miss (
    clk,
    rst_n,
    alloc_valid,
    alloc_handler,
    alloc_bucket_a,
    alloc_bucket_b,
    alloc_fingerprint,
    alloc_slot,
    alloc_epoch,
    alloc_key,
    alloc_slot_ready,
    alloc_near,
    flush_alloc_req,
    flush_alloc_flow,
    flush_alloc_take,
    flush_op_valid,
    flush_op_insert,
    flush_op_handler,
    flush_op_set,
    flush_key,
    flush_find_valid,
    flush_find_found,
    flush_insert_valid,
    flush_insert_take,
    flush_insert_slot,
    flush_insert_ready,
    flush_retry,
    visit_req,
    visit_bucket,
    visit_take,
    visit_skip,
    visit_done,
    age_op_valid,
    age_op_handler,
    age_op_slot,
    age_op_flow,
    age_op_probe,
    age_op_take,
    age_result_valid,
    age_result_handler,
    age_result_cached,
    age_result_evict,
    idle_timeout,
    close_timeout,
    drain_alloc_valid,
    drain_hold_valid,
    drain_release_valid,
    drain_handler,
    drain_slot,
    handler_draining,
    handler_active,
    handler_gen,
    handler_slot,
    handler_new,
    handler_fail,
    handler_dram_err,
    handler_replay,
    handler_done,
    handler_inv_req,
    handler_filling,
    handler_attached,
    free_any,
    free_index,
    spare,
    slot_ready_valid,
    slot_ready_handler,
    fill_valid,
    fill_ready,
    fill_slot,
    fill_flow,
    fill_handler,
    fill_data,
    fill_epoch,
    fill_tick,
    fill_new,
    fill_flush,
    fill_none,
    fill_last,
    fill_closed,
    inv_done_valid,
    inv_done_handler,
    release_valid,
    release_handler,
    pev_alloc_valid,
    pev_alloc_flow,
    pev_alloc_static,
    pev_alloc_discard,
    pev_alloc_handler,
    pev_alloc_way,
    pev_room,
    mem_rd_valid,
    mem_rd_ready,
    mem_rd_addr,
    mem_rd_len,
    mem_rd_tag,
    mem_rdat_valid,
    mem_rdat_data,
    mem_rdat_tag,
    mem_rdat_last,
    mem_rdat_err,
    mem_rdat_free,
    mem_wr_valid,
    mem_wr_ready,
    mem_wr_addr,
    mem_wr_len,
    mem_wr_tag,
    mem_wdat_valid,
    mem_wdat_ready,
    mem_wdat_data,
    mem_wdat_last,
    mem_b_valid,
    mem_b_tag,
    mem_b_err,
    ev_valid,
    ev_ready,
    ev_flow,
    ev_ctx,
    ev_static_dirty,
    stg_valid,
    stg_handler,
    stg_line,
    stg_data,
    stage_done_valid,
    stage_done_handler,
    dir_base,
    ctx_base,
    set_base,
    stash_base,
    buckets_log2,
    flow_start,
    tick,
    sweep_done,
    event_new,
    event_full,
    event_dram_err,
    event_stash
);
  parameter integer SLOTS = 8192;
  parameter integer HANDLERS = 64;
  parameter integer PENDING_EVICTS = 64;
  parameter integer STASH_ENTRIES = 256;
  parameter integer MOVE_BACK = 1;
  parameter integer RELOCATE = 1;
  parameter integer MARK_HANDLERS = 4;

  `include "mw_stream.vh"
  `include "mw_ctx.vh"
  `include "mw_mem_if.vh"

  localparam integer H = HANDLERS;
  localparam integer H_W = (HANDLERS > 1) ? $clog2(HANDLERS) : 1;
  localparam integer SET_W = $clog2(SLOTS / 4);
  localparam integer GEN_W = 4;
  localparam integer IX_W = REC_FLOW_W;
  localparam integer BKT_W = IX_W - 2;

  // Handler phases and the directory line
  `include "mw_flw_defs.vh"

  localparam integer LINE_W = DIR_LINE_W;
  localparam integer FP_W = 32;
  localparam integer S_W = (STASH_ENTRIES > 1) ? $clog2(STASH_ENTRIES) : 1;

  localparam [2:0] WAYS_FULL = 3'd4;

  input wire clk;
  input wire rst_n;

  // Allocation from the lookup pipeline
  input wire alloc_valid;
  input wire [H_W-1:0] alloc_handler;
  input wire [BKT_W-1:0] alloc_bucket_a;
  input wire [BKT_W-1:0] alloc_bucket_b;
  input wire [FP_W-1:0] alloc_fingerprint;
  input wire [REC_SLOT_W-1:0] alloc_slot;
  input wire [EPOCH_W-1:0] alloc_epoch;
  input wire [KEY_W-1:0] alloc_key;
  input wire alloc_slot_ready;

  // FLUSH by flow index: one request at a time, served by one handler, which asks the lookup
  // pipeline first to find the flow in its cache set and, if it is not cached, to insert it
  // The lookup's decision stage holds an operation that can take the free handler
  input wire alloc_near;
  input wire flush_alloc_req;
  input wire [IX_W-1:0] flush_alloc_flow;
  output wire flush_alloc_take;
  output wire flush_op_valid;
  output wire flush_op_insert;
  output wire [H_W-1:0] flush_op_handler;
  output wire [SET_W-1:0] flush_op_set;
  output wire [KEY_W-1:0] flush_key;
  input wire flush_find_valid;
  input wire flush_find_found;
  input wire flush_insert_valid;
  input wire flush_insert_take;
  input wire [REC_SLOT_W-1:0] flush_insert_slot;
  input wire flush_insert_ready;
  output wire flush_retry;

  // Aging visits: a handler per visited bucket, and one AGE operation per valid way
  input wire visit_req;
  input wire [BKT_W-1:0] visit_bucket;
  output wire visit_take;
  output wire visit_skip;
  output wire visit_done;
  output wire age_op_valid;
  output wire [H_W-1:0] age_op_handler;
  output wire [REC_SLOT_W-1:0] age_op_slot;
  output wire [IX_W-1:0] age_op_flow;
  output wire age_op_probe;
  input wire age_op_take;
  input wire age_result_valid;
  input wire [H_W-1:0] age_result_handler;
  input wire age_result_cached;
  input wire age_result_evict;
  input wire [15:0] idle_timeout;
  input wire [15:0] close_timeout;

  // Draining flows: a handler whose list holds the flow's frames until the drain ends. A new
  // one is allocated for a cached flow, or the flow's handler in dispatch stops replaying.
  input wire drain_alloc_valid;
  input wire drain_hold_valid;
  input wire drain_release_valid;
  input wire [H_W-1:0] drain_handler;
  input wire [REC_SLOT_W-1:0] drain_slot;
  output wire [H-1:0] handler_draining;

  // Handler status
  output wire [H-1:0] handler_active;
  output wire [H*GEN_W-1:0] handler_gen;
  output wire [H*REC_SLOT_W-1:0] handler_slot;
  output wire [H-1:0] handler_new;
  output wire [H-1:0] handler_fail;
  output wire [H-1:0] handler_dram_err;
  output wire [H-1:0] handler_replay;
  output wire [H-1:0] handler_done;
  output wire [H-1:0] handler_inv_req;
  output wire [H-1:0] handler_filling;
  // Its number and generation in a set row name it: a miss, a drain, or a FLUSH after its insert
  output reg [H-1:0] handler_attached;
  output wire free_any;
  output wire [H_W-1:0] free_index;
  // More than MARK_HANDLERS handlers free after the allocations in flight
  output wire spare;

  // Victim slot handed to the handler (its EVICT has left, or none was needed)
  input wire slot_ready_valid;
  input wire [H_W-1:0] slot_ready_handler;

  // FILL token
  output wire fill_valid;
  input wire fill_ready;
  output wire [REC_SLOT_W-1:0] fill_slot;
  output wire [IX_W-1:0] fill_flow;
  output wire [H_W-1:0] fill_handler;
  output wire [CTX_W-1:0] fill_data;
  output wire [EPOCH_W-1:0] fill_epoch;
  output wire [CX_TICK_W-1:0] fill_tick;
  output wire fill_new;
  output wire fill_flush;
  output wire fill_none;
  output wire fill_last;
  output wire fill_closed;

  input wire inv_done_valid;
  input wire [H_W-1:0] inv_done_handler;
  input wire release_valid;
  input wire [H_W-1:0] release_handler;

  // Pending evictions
  input wire pev_alloc_valid;
  input wire [IX_W-1:0] pev_alloc_flow;
  input wire pev_alloc_static;
  input wire pev_alloc_discard;
  input wire [H_W-1:0] pev_alloc_handler;
  input wire [1:0] pev_alloc_way;
  output wire pev_room;

  // DRAM client
  output wire mem_rd_valid;
  input wire mem_rd_ready;
  output wire [DRAM_ADDR_W-1:0] mem_rd_addr;
  output wire [MEM_LEN_W-1:0] mem_rd_len;
  output wire [MEM_TAG_W-1:0] mem_rd_tag;
  input wire mem_rdat_valid;
  input wire [DRAM_DATA_W-1:0] mem_rdat_data;
  input wire [MEM_TAG_W-1:0] mem_rdat_tag;
  input wire mem_rdat_last;
  input wire mem_rdat_err;
  output wire mem_rdat_free;
  output wire mem_wr_valid;
  input wire mem_wr_ready;
  output wire [DRAM_ADDR_W-1:0] mem_wr_addr;
  output wire [MEM_LEN_W-1:0] mem_wr_len;
  output wire [MEM_TAG_W-1:0] mem_wr_tag;
  output wire mem_wdat_valid;
  input wire mem_wdat_ready;
  output wire [DRAM_DATA_W-1:0] mem_wdat_data;
  output wire mem_wdat_last;
  input wire mem_b_valid;
  input wire [MEM_TAG_W-1:0] mem_b_tag;
  input wire mem_b_err;

  // Evicted contexts
  input wire ev_valid;
  output wire ev_ready;
  input wire [IX_W-1:0] ev_flow;
  input wire [CTX_W-1:0] ev_ctx;
  input wire ev_static_dirty;

  // Matched-set lines
  output wire stg_valid;
  output wire [5:0] stg_handler;
  output wire [1:0] stg_line;
  output wire [DRAM_DATA_W-1:0] stg_data;
  input wire stage_done_valid;
  input wire [5:0] stage_done_handler;

  // Configuration
  input wire [DRAM_ADDR_W-1:0] dir_base;
  input wire [DRAM_ADDR_W-1:0] ctx_base;
  input wire [DRAM_ADDR_W-1:0] set_base;
  input wire [DRAM_ADDR_W-1:0] stash_base;
  input wire [4:0] buckets_log2;
  input wire flow_start;
  input wire [15:0] tick;

  output wire sweep_done;
  output reg event_new;
  output reg event_full;
  output reg event_dram_err;
  output reg event_stash;


  // ---------------------------------------------------------------------------
  // Handler table
  reg [H-1:0] active;
  reg [GEN_W-1:0] gen[0:H-1];
  reg [PH_W-1:0] phase[0:H-1];
  reg [BKT_W-1:0] bucket_a[0:H-1];
  reg [BKT_W-1:0] bucket_b[0:H-1];
  reg [FP_W-1:0] fingerprint[0:H-1];
  reg [REC_SLOT_W-1:0] slot[0:H-1];
  reg [EPOCH_W-1:0] epoch[0:H-1];
  reg [H-1:0] wait_for[0:H-1];
  reg [H-1:0] released;
  reg [H-1:0] one_line;
  reg [H-1:0] line_b;
  reg [2:0] count_a[0:H-1];
  reg [2:0] count_b[0:H-1];
  reg [1:0] free_way_a[0:H-1];
  reg [1:0] free_way_b[0:H-1];
  reg [7:0] candidates[0:H-1];
  reg [IX_W-1:0] flow_index[0:H-1];
  reg [H-1:0] beat_one;
  reg [H-1:0] key_ok;
  reg [H-1:0] error_seen;
  reg [H-1:0] found;
  reg [H-1:0] slot_ready;
  reg [H-1:0] dir_write_out;
  reg [H-1:0] fail_full;
  reg [H-1:0] inv_done;
  reg [H-1:0] overflow_seen;
  reg [H-1:0] stash_done;
  reg [H-1:0] stash_insert;
  reg [S_W:0] stash_next[0:H-1];
  reg [2:0] set_lines[0:H-1];
  reg [1:0] set_line[0:H-1];
  reg [H-1:0] flush;
  reg [H-1:0] flush_none;
  reg [H-1:0] age;
  wire [H*PH_W-1:0] phase_flat;
  wire [H-1:0] wait_done;
  wire [H-1:0] todo_any;
  wire [H-1:0] age_find;
  wire [H-1:0] moving;
  wire move_busy;

  // Relocation of a resident, one at a time in the unit. The owner's third bucket is the
  // resident's other bucket, held while reloc_claim is set.
  reg [H-1:0] reloc_done;
  wire reloc_busy;
  wire [H_W-1:0] reloc_owner;
  wire [2:0] reloc_index;
  wire reloc_claim;
  wire [BKT_W-1:0] reloc_bucket;
  wire [FP_W-1:0] reloc_fp;
  wire [SET_W-1:0] reloc_set;
  wire [1:0] reloc_free;
  wire [REC_SLOT_W-1:0] reloc_slot;
  wire [H-1:0] reloc_wait;
  wire reloc_cand_valid;
  wire [H*BKT_W-1:0] bucket_a_flat;
  wire [H*BKT_W-1:0] bucket_b_flat;

  genvar g;
  generate
    for (g = 0; g < H; g = g + 1) begin : g_status
      assign handler_gen[g*GEN_W+:GEN_W] = gen[g];
      assign handler_slot[g*REC_SLOT_W+:REC_SLOT_W] = slot[g];
      assign handler_new[g] = !found[g];
      assign handler_dram_err[g] = !fail_full[g];
      assign bucket_a_flat[g*BKT_W+:BKT_W] = bucket_a[g];
      assign bucket_b_flat[g*BKT_W+:BKT_W] = bucket_b[g];
      assign phase_flat[g*PH_W+:PH_W] = phase[g];
      assign wait_done[g] = (wait_for[g] == {H{1'b0}});
      assign todo_any[g] = (candidates[g][3:0] != 4'd0);
    end
  endgenerate

  assign handler_active = active;

  // ---------------------------------------------------------------------------
  // Scheduler and the shared resources the handlers wait for
  wire fill_loading;
  wire insert_loading;
  wire dir_write_valid;
  wire fill_read;
  wire insert_read;
  wire fill_next;
  wire insert_next;
  wire act_valid;
  wire [H_W-1:0] act;
  wire [H-1:0] act_grant;
  wire stash_lost;
  wire stash_found_valid;
  wire [H_W-1:0] stash_found_handler;
  wire stash_hit;
  wire [IX_W-1:0] stash_hit_flow;
  wire [S_W:0] stash_hit_after;
  wire stash_free_any;
  wire [IX_W-1:0] stash_free_flow;
  wire [IX_W:0] table_size;
  wire fill_has_set;
  wire act_pev_hit;
  wire pev_discard_any;
  wire copy_busy;
  wire copy_loading;
  wire dir_write_take;
  wire write_error;
  wire rdq_room;

  mw_flw_sched #(
      .HANDLERS(HANDLERS)
  ) u_sched (
      .clk               (clk),
      .rst_n             (rst_n),
      .active            (active),
      .phase_flat        (phase_flat),
      .wait_done         (wait_done),
      .todo_any          (todo_any),
      .slot_ready        (slot_ready),
      .dir_write_out     (dir_write_out),
      .inv_done          (inv_done),
      .age               (age),
      .flush             (flush),
      .flush_none        (flush_none),
      .reloc_busy        (reloc_busy),
      .move_busy         (move_busy),
      .rdq_room          (rdq_room),
      .dir_write_valid   (dir_write_valid),
      .insert_loading    (insert_loading),
      .insert_next       (insert_next),
      .pev_discard_any   (pev_discard_any),
      .copy_busy         (copy_busy),
      .copy_loading      (copy_loading),
      .fill_valid        (fill_valid),
      .fill_loading      (fill_loading),
      .fill_next         (fill_next),
      .fill_token        (fill_valid && fill_ready && !fill_flush),
      .fill_handler      (fill_handler),
      .fill_has_set      (fill_has_set),
      .stage_done_valid  (stage_done_valid),
      .stage_done_handler(stage_done_handler),
      .handler_fail      (handler_fail),
      .handler_replay    (handler_replay),
      .handler_done      (handler_done),
      .handler_draining  (handler_draining),
      .handler_inv_req   (handler_inv_req),
      .handler_filling   (handler_filling),
      .age_find          (age_find),
      .act_valid         (act_valid),
      .act               (act),
      .act_grant         (act_grant)
  );

  // Fields of the acting handler, selected by its one-hot grant. Selected by the index,
  // every read multiplexer of the table hangs on the same six bits.
  reg [PH_W-1:0] act_phase;
  reg [BKT_W-1:0] act_bucket_a;
  reg [BKT_W-1:0] act_bucket_b;
  reg [FP_W-1:0] act_fingerprint;
  reg [REC_SLOT_W-1:0] act_slot;
  reg [EPOCH_W-1:0] act_epoch;
  reg [2:0] act_count_a;
  reg [2:0] act_count_b;
  reg [1:0] act_free_way_a;
  reg [1:0] act_free_way_b;
  reg [7:0] act_candidates;
  reg [IX_W-1:0] act_flow;
  reg [S_W:0] act_stash_next;
  reg [2:0] act_set_lines;
  integer i11;
  always @* begin
    act_phase = {PH_W{1'b0}};
    act_bucket_a = {BKT_W{1'b0}};
    act_bucket_b = {BKT_W{1'b0}};
    act_fingerprint = {FP_W{1'b0}};
    act_slot = {REC_SLOT_W{1'b0}};
    act_epoch = {EPOCH_W{1'b0}};
    act_count_a = 3'd0;
    act_count_b = 3'd0;
    act_free_way_a = 2'd0;
    act_free_way_b = 2'd0;
    act_candidates = 8'd0;
    act_flow = {IX_W{1'b0}};
    act_stash_next = {(S_W + 1) {1'b0}};
    act_set_lines = 3'd0;
    for (i11 = 0; i11 < H; i11 = i11 + 1) begin
      act_phase = act_phase | (phase[i11] & {PH_W{act_grant[i11]}});
      act_bucket_a = act_bucket_a | (bucket_a[i11] & {BKT_W{act_grant[i11]}});
      act_bucket_b = act_bucket_b | (bucket_b[i11] & {BKT_W{act_grant[i11]}});
      act_fingerprint = act_fingerprint | (fingerprint[i11] & {FP_W{act_grant[i11]}});
      act_slot = act_slot | (slot[i11] & {REC_SLOT_W{act_grant[i11]}});
      act_epoch = act_epoch | (epoch[i11] & {EPOCH_W{act_grant[i11]}});
      act_count_a = act_count_a | (count_a[i11] & {3{act_grant[i11]}});
      act_count_b = act_count_b | (count_b[i11] & {3{act_grant[i11]}});
      act_free_way_a = act_free_way_a | (free_way_a[i11] & {2{act_grant[i11]}});
      act_free_way_b = act_free_way_b | (free_way_b[i11] & {2{act_grant[i11]}});
      act_candidates = act_candidates | (candidates[i11] & {8{act_grant[i11]}});
      act_flow = act_flow | (flow_index[i11] & {IX_W{act_grant[i11]}});
      act_stash_next = act_stash_next | (stash_next[i11] & {(S_W + 1) {act_grant[i11]}});
      act_set_lines = act_set_lines | (set_lines[i11] & {3{act_grant[i11]}});
    end
  end

  wire act_age = |(age & act_grant);
  wire act_error_seen = |(error_seen & act_grant);
  wire act_flush = |(flush & act_grant);
  wire act_flush_none = |(flush_none & act_grant);
  wire act_found = |(found & act_grant);
  wire act_key_ok = |(key_ok & act_grant);
  wire act_moving = |(moving & act_grant);
  wire act_one_line = |(one_line & act_grant);
  wire act_overflow_seen = |(overflow_seen & act_grant);
  wire act_reloc_done = |(reloc_done & act_grant);
  wire act_stash_done = |(stash_done & act_grant);
  wire act_stash_insert = |(stash_insert & act_grant);

  assign fill_next = act_valid && (act_phase == PH_READY);
  assign insert_next = act_valid &&
      ((act_phase == PH_INSERT) || (act_phase == PH_AGE_WRITE) || (act_phase == PH_RELOC_LINE));

  // Lowest candidate way of the two lines
  wire act_has_candidate;
  wire [2:0] act_candidate;

  mw_ffs #(
      .N    (8),
      .IDX_W(3)
  ) u_candidate_ffs (
      .vec  (act_candidates),
      .found(act_has_candidate),
      .index(act_candidate)
  );

  wire [BKT_W-1:0] act_candidate_bucket = act_candidate[2] ? act_bucket_b : act_bucket_a;
  wire [IX_W-1:0] act_candidate_flow = {act_candidate_bucket, act_candidate[1:0]};
  wire act_insert_b = (act_count_b < act_count_a);
  wire [IX_W-1:0] act_insert_flow = act_insert_b ? {act_bucket_b, act_free_way_b} :
      {act_bucket_a, act_free_way_a};
  wire act_table_full = (act_count_a == WAYS_FULL) && (act_count_b == WAYS_FULL);

  // ---------------------------------------------------------------------------
  // Read responses
  wire [H_W-1:0] rsp = mem_rdat_tag[H_W-1:0];
  wire rsp_valid = mem_rdat_valid && active[rsp];
  wire [PH_W-1:0] rsp_phase = phase[rsp];
  // Line A may come back before line B has been asked for
  wire rsp_dir = rsp_valid && ((rsp_phase == PH_DIR_WAIT) || (rsp_phase == PH_DIR_B));
  wire rsp_ctx = rsp_valid && (rsp_phase == PH_CTX_WAIT);
  wire rsp_set = rsp_valid && (rsp_phase == PH_SET_WAIT);
  wire rsp_reloc = rsp_valid && (rsp_phase == PH_RELOC_DIR_WAIT);
  wire rsp_beat_one = beat_one[rsp];

  // Decoded response, from mw_flw_read
  wire [3:0] line_match;
  wire [2:0] line_count;
  wire [1:0] line_free;
  wire [2:0] rsp_set_lines;
  wire key_check;
  wire [H_W-1:0] key_check_handler;
  wire [KEY_W-1:0] key_ram_data;
  wire key_match;
  wire key_ram_rd = rsp_ctx && !rsp_beat_one;
  wire beat_idle;
  wire beat_movable;

  // ---------------------------------------------------------------------------
  // Handler state updates
  wire fill_sent = fill_valid && fill_ready && fill_last;
  wire [H_W-1:0] fill_sent_handler = fill_handler;

  wire b_dir_valid;
  wire [H_W-1:0] b_dir_handler;

  // Allocation and the bucket waits of a new handler
  wire [S_W-1:0] flush_entry_index;
  wire flush_entry_valid;
  wire [SET_W-1:0] flush_entry_set;
  wire [BKT_W-1:0] flush_entry_bucket;
  wire [BKT_W-1:0] flush_entry_bucket_b;
  wire [BKT_W-1:0] new_bucket_a;
  wire [BKT_W-1:0] new_bucket_b;
  wire [H-1:0] release_now;
  wire [H-1:0] alloc_wait;
  wire [H_W-1:0] flush_owner;
  wire flush_stash;
  wire flush_stash_found;

  mw_flw_alloc #(
      .HANDLERS     (HANDLERS),
      .STASH_ENTRIES(STASH_ENTRIES),
      .MARK_HANDLERS(MARK_HANDLERS)
  ) u_alloc (
      .clk                 (clk),
      .rst_n               (rst_n),
      .active              (active),
      .released            (released),
      .dir_write_out       (dir_write_out),
      .phase_flat          (phase_flat),
      .bucket_a_flat       (bucket_a_flat),
      .bucket_b_flat       (bucket_b_flat),
      .reloc_wait          (reloc_wait),
      .third_valid         (reloc_claim),
      .third_owner         (reloc_owner),
      .third_bucket        (reloc_bucket),
      .release_valid       (release_valid),
      .release_handler     (release_handler),
      .fill_sent           (fill_sent),
      .fill_sent_handler   (fill_sent_handler),
      .b_dir_valid         (b_dir_valid),
      .b_dir_handler       (b_dir_handler),
      .alloc_valid         (alloc_valid),
      .alloc_bucket_a      (alloc_bucket_a),
      .alloc_bucket_b      (alloc_bucket_b),
      .drain_alloc_valid   (drain_alloc_valid),
      .alloc_near          (alloc_near),
      .reloc_test          (reloc_cand_valid),
      .flush_alloc_req     (flush_alloc_req),
      .flush_alloc_flow    (flush_alloc_flow),
      .table_size          (table_size),
      .flush_entry_valid   (flush_entry_valid),
      .flush_entry_bucket  (flush_entry_bucket),
      .flush_entry_bucket_b(flush_entry_bucket_b),
      .visit_req           (visit_req),
      .visit_bucket        (visit_bucket),
      .free_any            (free_any),
      .free_index          (free_index),
      .spare               (spare),
      .release_now         (release_now),
      .alloc_wait          (alloc_wait),
      .new_bucket_a        (new_bucket_a),
      .new_bucket_b        (new_bucket_b),
      .flush_alloc_take    (flush_alloc_take),
      .flush_entry_index   (flush_entry_index),
      .flush_owner         (flush_owner),
      .flush_stash         (flush_stash),
      .flush_stash_found   (flush_stash_found),
      .visit_take          (visit_take),
      .visit_skip          (visit_skip)
  );

  reg  [SET_W-1:0] flush_set;
  wire [ PH_W-1:0] flush_phase = phase[flush_owner];
  assign flush_op_valid = active[flush_owner] && flush[flush_owner] &&
      ((flush_phase == PH_FLUSH_FIND) || (flush_phase == PH_FLUSH_INSERT));
  assign flush_op_insert = (flush_phase == PH_FLUSH_INSERT);
  assign flush_op_handler = flush_owner;
  assign flush_op_set = flush_set;
  assign flush_retry = flush_insert_valid && !flush_insert_take;

  // Aging: the next way to look at is the lowest one still to do (candidate bits 3:0), and
  // the ways to clear collect in candidate bits 7:4
  assign visit_done = release_valid && age[release_handler];

  // Aging visits and move-back, from mw_flw_visit
  wire age_pick_valid;
  wire [H_W-1:0] age_pick;

  assign age_op_valid = age_pick_valid;
  assign age_op_handler = age_pick;
  assign age_op_slot = (phase[age_pick] == PH_RELOC_PROBE) ? reloc_slot : slot[age_pick];
  assign age_op_flow = flow_index[age_pick];
  assign age_op_probe = (phase[age_pick] == PH_MOVE_FIND) || (phase[age_pick] == PH_RELOC_PROBE);

  wire act_has_todo;
  wire act_has_freed;
  wire [1:0] act_freed_way;
  wire act_move_tried;
  wire act_age_idle;
  wire act_move_ok;
  wire way_read;
  wire clear_read;
  wire [LINE_W-1:0] way_line;
  wire way_loading;
  wire [H_W-1:0] way_loading_handler;
  wire [1:0] way_loading_way;
  wire [REC_SLOT_W-1:0] way_slot;
  wire keep_valid;
  wire [H_W-1:0] keep_handler;
  wire [1:0] keep_way;
  wire move_search;
  wire move_found_valid;
  wire [H_W-1:0] move_found_handler;
  wire move_found_hit;
  wire [S_W-1:0] move_found_entry;
  wire [FP_W-1:0] move_found_fingerprint;
  wire [SET_W-1:0] move_found_set;
  wire [IX_W-1:0] move_found_flow;
  wire [REC_SLOT_W-1:0] move_slot;
  wire copy_read;
  wire [H_W-1:0] copy_handler;
  wire [IX_W-1:0] copy_flow;
  wire [CTX_W-1:0] copy_data;
  wire stash_free_valid;
  // Zero extension of the handler number to a tag, upper bits unused
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MEM_TAG_W+H_W-1:0] copy_tag_wide = {{MEM_TAG_W{1'b0}}, copy_handler};
  /* verilator lint_on UNUSEDSIGNAL */
  // ---------------------------------------------------------------------------
  // Relocation candidate: the way of line A or B read by the owner's pick. Its other bucket
  // is taken only when no other handler holds or waits for it, including a handler allocated
  // in this cycle, so the owner never waits for its third bucket.
  wire reloc_cand_recorded;
  wire [BKT_W-1:0] reloc_cand_other;
  wire [FP_W-1:0] reloc_cand_fp;
  wire [SET_W-1:0] reloc_cand_set;
  wire [BKT_W-1:0] reloc_from;
  wire reloc_last;
  wire act_reloc;
  wire reloc_claim_ok;
  wire reloc_read = act_valid && (act_phase == PH_RELOC_PICK);
  wire reloc_start = act_valid && (act_phase == PH_EVAL) && !act_error_seen &&
      !act_has_candidate && !(act_overflow_seen && !act_stash_done) && act_table_full &&
      !stash_free_any && (RELOCATE != 0) && !act_reloc_done && !reloc_busy;

  // Ways out of a try: another handler has the bucket, line O is full or unreadable, the
  // flow is cached, has a write-back in flight, or its state beat keeps it in place
  wire reloc_next_valid = (reloc_cand_valid && !reloc_claim_ok) ||
      (rsp_reloc && (mem_rdat_err || (line_count == WAYS_FULL))) ||
      (age_result_valid && (phase[age_result_handler] == PH_RELOC_PROBE) && age_result_cached) ||
      (act_valid && (act_phase == PH_CTX_REQ) && act_pev_hit && !act_age && act_reloc) ||
      (act_valid && (act_phase == PH_CTX_DONE) && act_reloc && (act_error_seen || !act_move_ok));

  mw_flw_reloc #(
      .SLOTS   (SLOTS),
      .HANDLERS(HANDLERS)
  ) u_reloc (
      .clk             (clk),
      .rst_n           (rst_n),
      .start_valid     (reloc_start),
      .start_handler   (act),
      .cand_valid      (reloc_cand_valid),
      .cand_recorded   (reloc_cand_recorded),
      .cand_other      (reloc_cand_other),
      .cand_fp         (reloc_cand_fp),
      .cand_set        (reloc_cand_set),
      .next_valid      (reloc_next_valid),
      .line_ok         (rsp_reloc && !mem_rdat_err && (line_count != WAYS_FULL)),
      .line_free       (line_free),
      .done_valid      (b_dir_valid && (phase[b_dir_handler] == PH_RELOC_LINE_B)),
      .act             (act),
      .owner_bucket_a  (bucket_a[reloc_owner]),
      .owner_bucket_b  (bucket_b[reloc_owner]),
      .owner_one_line  (one_line[reloc_owner]),
      .handler_hold    (active & ~released),
      .handler_bucket_a(bucket_a_flat),
      .handler_bucket_b(bucket_b_flat),
      .alloc_valid     (alloc_valid),
      .alloc_bucket_a  (alloc_bucket_a),
      .alloc_bucket_b  (alloc_bucket_b),
      .new_bucket_a    (new_bucket_a),
      .new_bucket_b    (new_bucket_b),
      .busy            (reloc_busy),
      .owner           (reloc_owner),
      .index           (reloc_index),
      .claim           (reloc_claim),
      .claim_ok        (reloc_claim_ok),
      .last            (reloc_last),
      .bucket          (reloc_bucket),
      .from            (reloc_from),
      .fp              (reloc_fp),
      .set             (reloc_set),
      .free            (reloc_free),
      .slot            (reloc_slot),
      .act_owns        (act_reloc),
      .wait_vec        (reloc_wait)
  );

  // The owner gives its third bucket back and tries the next way, or goes to the stash
  task reloc_next;
    input [H_W-1:0] index;
    begin
      if (reloc_last) begin
        reloc_done[index] <= 1'b1;
        phase[index] <= PH_EVAL;
      end else begin
        phase[index] <= PH_RELOC_PICK;
      end
    end
  endtask

  // Fields of a handler taken by a miss, a FLUSH, an aging visit or a drain
  task take_handler;
    input [H_W-1:0] index;
    input take_released;
    input [PH_W-1:0] take_phase;
    input [H-1:0] take_wait;
    input [BKT_W-1:0] take_bucket_a;
    input [BKT_W-1:0] take_bucket_b;
    input take_one_line;
    input take_found;
    input take_slot_ready;
    input take_stash_done;
    input take_flush;
    input take_age;
    input take_attached;
    begin
      active[index] <= 1'b1;
      released[index] <= take_released;
      phase[index] <= take_phase;
      wait_for[index] <= take_wait;
      bucket_a[index] <= take_bucket_a;
      bucket_b[index] <= take_bucket_b;
      one_line[index] <= take_one_line;
      error_seen[index] <= 1'b0;
      found[index] <= take_found;
      slot_ready[index] <= take_slot_ready;
      dir_write_out[index] <= 1'b0;
      fail_full[index] <= 1'b0;
      inv_done[index] <= 1'b0;
      overflow_seen[index] <= 1'b0;
      stash_done[index] <= take_stash_done;
      reloc_done[index] <= 1'b0;
      handler_attached[index] <= take_attached;
      stash_insert[index] <= 1'b0;
      flush[index] <= take_flush;
      flush_none[index] <= 1'b0;
      age[index] <= take_age;
    end
  endtask

  integer i6;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= {H{1'b0}};
      released <= {H{1'b0}};
      one_line <= {H{1'b0}};
      line_b <= {H{1'b0}};
      beat_one <= {H{1'b0}};
      key_ok <= {H{1'b0}};
      error_seen <= {H{1'b0}};
      found <= {H{1'b0}};
      slot_ready <= {H{1'b0}};
      dir_write_out <= {H{1'b0}};
      fail_full <= {H{1'b0}};
      inv_done <= {H{1'b0}};
      overflow_seen <= {H{1'b0}};
      stash_done <= {H{1'b0}};
      stash_insert <= {H{1'b0}};
      flush <= {H{1'b0}};
      flush_none <= {H{1'b0}};
      age <= {H{1'b0}};
      flush_set <= {SET_W{1'b0}};
      reloc_done <= {H{1'b0}};
      handler_attached <= {H{1'b0}};
      for (i6 = 0; i6 < H; i6 = i6 + 1) begin
        gen[i6] <= {GEN_W{1'b0}};
        phase[i6] <= PH_IDLE;
        wait_for[i6] <= {H{1'b0}};
        bucket_a[i6] <= {BKT_W{1'b0}};
        bucket_b[i6] <= {BKT_W{1'b0}};
        fingerprint[i6] <= {FP_W{1'b0}};
        slot[i6] <= {REC_SLOT_W{1'b0}};
        epoch[i6] <= {EPOCH_W{1'b0}};
        count_a[i6] <= 3'd0;
        count_b[i6] <= 3'd0;
        free_way_a[i6] <= 2'd0;
        free_way_b[i6] <= 2'd0;
        candidates[i6] <= 8'd0;
        flow_index[i6] <= {IX_W{1'b0}};
        set_lines[i6] <= 3'd0;
        stash_next[i6] <= {(S_W + 1) {1'b0}};
        set_line[i6] <= 2'd0;
      end
    end else begin
      // Waiters stop waiting for released handlers
      for (i6 = 0; i6 < H; i6 = i6 + 1) begin
        wait_for[i6] <= wait_for[i6] & ~release_now;
      end
      released <= released | release_now;

      // Allocation
      if (alloc_valid) begin
        take_handler(alloc_handler, 1'b0, PH_WAIT, alloc_wait, alloc_bucket_a, alloc_bucket_b,
                     (alloc_bucket_a == alloc_bucket_b), 1'b0, alloc_slot_ready, 1'b0, 1'b0, 1'b0,
                     1'b1);
        fingerprint[alloc_handler] <= alloc_fingerprint;
        slot[alloc_handler] <= alloc_slot;
        epoch[alloc_handler] <= alloc_epoch;
        stash_next[alloc_handler] <= {(S_W + 1) {1'b0}};
      end
      if (visit_take) begin
        take_handler(free_index, 1'b0, PH_WAIT, {H{1'b0}}, visit_bucket, visit_bucket, 1'b1, 1'b1,
                     1'b0, 1'b1, 1'b0, 1'b1, 1'b0);
        stash_next[free_index] <= {(S_W + 1) {1'b0}};
      end
      if (flush_alloc_take) begin
        take_handler(free_index, 1'b0, PH_WAIT, alloc_wait, new_bucket_a, new_bucket_b, 1'b1, 1'b1,
                     1'b0, 1'b1, 1'b1, 1'b0, 1'b0);
        flow_index[free_index] <= flush_alloc_flow;
        flush_set <= flush_entry_set;
      end

      // Scheduled action
      if (act_valid) begin
        case (act_phase)
          PH_WAIT: begin
            if (act_flush && flush_stash && flush_stash_found) begin
              phase[act] <= PH_FLUSH_FIND;
            end else if (act_flush && flush_stash) begin
              flush_none[act] <= 1'b1;
              slot_ready[act] <= 1'b1;
              phase[act] <= PH_READY;
            end else begin
              phase[act] <= PH_DIR_A;
            end
          end
          PH_DIR_A: begin
            line_b[act] <= 1'b0;
            phase[act]  <= act_one_line ? PH_DIR_WAIT : PH_DIR_B;
          end
          PH_DIR_B: phase[act] <= PH_DIR_WAIT;
          PH_EVAL: begin
            if (act_error_seen) begin
              phase[act] <= PH_FAIL;
            end else if (act_has_candidate) begin
              flow_index[act] <= act_candidate_flow;
              candidates[act][act_candidate] <= 1'b0;
              phase[act] <= PH_CTX_REQ;
            end else if (act_overflow_seen && !act_stash_done) begin
              phase[act] <= PH_STASH;
            end else if (!act_table_full) begin
              flow_index[act] <= act_insert_flow;
              stash_insert[act] <= 1'b0;
              phase[act] <= PH_INSERT;
            end else if (stash_free_any) begin
              stash_insert[act] <= 1'b1;
              phase[act] <= PH_INSERT;
            end else if ((RELOCATE != 0) && !act_reloc_done && reloc_busy) begin
              phase[act] <= PH_RELOC_WAIT;
            end else if ((RELOCATE != 0) && !act_reloc_done) begin
              phase[act] <= PH_RELOC_PICK;
            end else begin
              fail_full[act] <= 1'b1;
              phase[act] <= PH_FAIL;
            end
          end
          PH_STASH: phase[act] <= PH_STASH_WAIT;
          PH_CTX_REQ: begin
            if (!act_pev_hit) begin
              beat_one[act] <= 1'b0;
              phase[act] <= PH_CTX_WAIT;
            end else if (act_age && act_moving) begin
              stash_next[act] <= act_stash_next + 1'b1;
              phase[act] <= PH_AGE_NEXT;
            end else if (act_age) begin
              candidates[act][{1'b0, act_flow[1:0]}] <= 1'b0;
              phase[act] <= PH_AGE_NEXT;
            end else if (act_reloc) begin
              reloc_next(act);
            end
          end
          PH_AGE_NEXT: begin
            if (act_has_todo) begin
              phase[act] <= PH_AGE_LINE;
            end else if (act_has_freed && !act_move_tried) begin
              phase[act] <= PH_MOVE_SEARCH;
            end else if (act_has_freed) begin
              phase[act] <= PH_AGE_WRITE;
            end else begin
              phase[act] <= PH_DISPATCH;
            end
          end
          PH_MOVE_SEARCH: begin
            if (!move_busy) begin
              phase[act] <= PH_MOVE_WAIT;
            end
          end
          PH_MOVE_COPY: begin
            if (act_has_freed) begin
              dir_write_out[act] <= 1'b1;
              phase[act] <= PH_MOVE_COPY_B;
            end else begin
              phase[act] <= PH_AGE_NEXT;
            end
          end
          PH_AGE_WRITE: begin
            dir_write_out[act] <= act_has_freed;
            phase[act] <= PH_DISPATCH;
          end
          PH_CTX_DONE: begin
            if (act_reloc) begin
              error_seen[act] <= 1'b0;
              if (!act_error_seen && act_move_ok) begin
                phase[act] <= PH_RELOC_COPY;
              end else begin
                reloc_next(act);
              end
            end else if (act_age && act_moving) begin
              error_seen[act] <= 1'b0;
              if (!act_error_seen && act_move_ok) begin
                phase[act] <= PH_MOVE_COPY;
              end else begin
                stash_next[act] <= act_stash_next + 1'b1;
                phase[act] <= PH_AGE_NEXT;
              end
            end else if (act_age) begin
              candidates[act][{1'b0, act_flow[1:0]}] <= 1'b0;
              candidates[act][{1'b1, act_flow[1:0]}] <= !act_error_seen && act_age_idle;
              error_seen[act] <= 1'b0;
              phase[act] <= PH_AGE_NEXT;
            end else if (act_flush) begin
              set_line[act] <= 2'd0;
              if (act_error_seen) begin
                flush_none[act] <= 1'b1;
                slot_ready[act] <= 1'b1;
                phase[act] <= PH_READY;
              end else begin
                phase[act] <= (act_set_lines != 3'd0) ? PH_SET_REQ : PH_FLUSH_INSERT;
              end
            end else if (act_error_seen) begin
              phase[act] <= PH_FAIL;
            end else if (act_key_ok) begin
              found[act] <= 1'b1;
              set_line[act] <= 2'd0;
              phase[act] <= (act_set_lines != 3'd0) ? PH_SET_REQ : PH_READY;
            end else begin
              phase[act] <= PH_EVAL;
            end
          end
          PH_SET_REQ: phase[act] <= PH_SET_WAIT;
          PH_RELOC_PICK: phase[act] <= PH_RELOC_CHECK;
          PH_RELOC_WAIT: phase[act] <= PH_EVAL;
          PH_RELOC_DIR: phase[act] <= PH_RELOC_DIR_WAIT;
          PH_RELOC_COPY, PH_RELOC_LINE: begin
            dir_write_out[act] <= 1'b1;
            phase[act] <= (act_phase == PH_RELOC_COPY) ? PH_RELOC_COPY_B : PH_RELOC_LINE_B;
          end
          PH_INSERT: begin
            if (stash_lost) begin
              fail_full[act] <= 1'b1;
              phase[act] <= PH_FAIL;
            end else begin
              dir_write_out[act] <= 1'b1;
              if (act_stash_insert) begin
                flow_index[act] <= stash_free_flow;
              end
              phase[act] <= PH_READY;
            end
          end
          PH_READY: begin
            if (!key_ram_rd) begin
              phase[act] <= PH_FILL;
            end
          end
          default: phase[act] <= act_phase;
        endcase
      end

      // Read responses
      if (rsp_dir) begin
        if (mem_rdat_err) begin
          error_seen[rsp] <= 1'b1;
        end
        if (mem_rdat_data[DIR_OVERFLOW_LSB]) begin
          overflow_seen[rsp] <= 1'b1;
        end
        if (!line_b[rsp]) begin
          candidates[rsp][3:0] <= line_match;
          count_a[rsp] <= line_count;
          free_way_a[rsp] <= line_free;
          if (one_line[rsp]) begin
            candidates[rsp][7:4] <= 4'd0;
            count_b[rsp] <= line_count;
            free_way_b[rsp] <= line_free;
            phase[rsp] <= PH_EVAL;
          end
          line_b[rsp] <= 1'b1;
        end else begin
          candidates[rsp][7:4] <= line_match;
          count_b[rsp] <= line_count;
          free_way_b[rsp] <= line_free;
          phase[rsp] <= PH_EVAL;
        end
      end
      if (rsp_ctx) begin
        if (mem_rdat_err) begin
          error_seen[rsp] <= 1'b1;
        end
        if (!rsp_beat_one) begin
          beat_one[rsp] <= 1'b1;
        end else begin
          set_lines[rsp] <= rsp_set_lines;
          phase[rsp] <= PH_CTX_DONE;
        end
      end
      if (rsp_set) begin
        if (mem_rdat_err) begin
          error_seen[rsp] <= 1'b1;
        end
        set_line[rsp] <= set_line[rsp] + 2'd1;
        if (mem_rdat_last) begin
          phase[rsp] <= error_seen[rsp] || mem_rdat_err ? PH_FAIL : PH_READY;
        end
      end
      if (key_check) begin
        key_ok[key_check_handler] <= key_match;
      end

      // Flush handler: directory way, set lines, and the results of its pipeline operations
      if (rsp_dir && flush[rsp]) begin
        flush_set <= mem_rdat_data[flow_index[rsp][1:0]*DIR_WAY_W+DIR_WAY_SET_LSB+:SET_W];
        if (mem_rdat_err || !mem_rdat_data[flow_index[rsp][1:0]*DIR_WAY_W+DIR_WAY_VALID_LSB]) begin
          flush_none[rsp] <= 1'b1;
          slot_ready[rsp] <= 1'b1;
          phase[rsp] <= PH_READY;
        end else begin
          phase[rsp] <= PH_FLUSH_FIND;
        end
      end
      if (rsp_set && flush[rsp] && mem_rdat_last) begin
        if (error_seen[rsp] || mem_rdat_err) begin
          flush_none[rsp] <= 1'b1;
          slot_ready[rsp] <= 1'b1;
          phase[rsp] <= PH_READY;
        end else begin
          phase[rsp] <= PH_FLUSH_INSERT;
        end
      end
      if (flush_find_valid) begin
        phase[flush_owner] <= flush_find_found ? PH_DISPATCH : PH_CTX_REQ;
      end

      // Aging visit: valid ways of the line, the set of the next way, and the results
      if (rsp_dir && age[rsp]) begin
        for (i6 = 0; i6 < 4; i6 = i6 + 1) begin
          candidates[rsp][i6]   <= mem_rdat_data[i6*DIR_WAY_W+DIR_WAY_VALID_LSB];
          candidates[rsp][4+i6] <= 1'b0;
        end
        phase[rsp] <= mem_rdat_err ? PH_DISPATCH : PH_AGE_NEXT;
      end

      // Move-back: search result and the copy's B response
      if (move_found_valid && move_found_hit) begin
        flow_index[move_found_handler] <= move_found_flow;
        stash_next[move_found_handler] <= {1'b0, move_found_entry};
        fingerprint[move_found_handler] <= move_found_fingerprint;
        slot[move_found_handler] <= move_slot;
        phase[move_found_handler] <= PH_MOVE_FIND;
      end
      if (move_found_valid && !move_found_hit) begin
        phase[move_found_handler] <= PH_AGE_NEXT;
      end
      // Relocation: candidate, line O, context copy and line O written. After the line's B
      // response the new flow is inserted into the resident's old way like into a free way.
      if (reloc_cand_valid) begin
        if (reloc_claim_ok) begin
          flow_index[reloc_owner] <= {reloc_from, reloc_index[1:0]};
          phase[reloc_owner] <= PH_RELOC_DIR;
        end else begin
          reloc_next(reloc_owner);
        end
      end
      if (rsp_reloc) begin
        if (mem_rdat_err || (line_count == WAYS_FULL)) begin
          reloc_next(rsp);
        end else begin
          phase[rsp] <= PH_RELOC_PROBE;
        end
      end
      if (b_dir_valid && (phase[b_dir_handler] == PH_RELOC_COPY_B)) begin
        phase[b_dir_handler] <= PH_RELOC_LINE;
      end
      if (b_dir_valid && (phase[b_dir_handler] == PH_RELOC_LINE_B)) begin
        reloc_done[b_dir_handler] <= 1'b1;
        if (reloc_index[2]) begin
          count_b[b_dir_handler] <= 3'd3;
          free_way_b[b_dir_handler] <= reloc_index[1:0];
        end else begin
          count_a[b_dir_handler] <= 3'd3;
          free_way_a[b_dir_handler] <= reloc_index[1:0];
        end
        phase[b_dir_handler] <= PH_EVAL;
      end
      if (b_dir_valid && (phase[b_dir_handler] == PH_MOVE_COPY_B)) begin
        phase[b_dir_handler] <= PH_AGE_WRITE;
      end
      if (way_loading) begin
        slot[way_loading_handler] <= way_slot;
        flow_index[way_loading_handler] <= {bucket_a[way_loading_handler], way_loading_way};
        phase[way_loading_handler] <= PH_AGE_FIND;
      end
      // An aged cached flow whose context shows held segments was written back, and its way stays
      if (keep_valid) begin
        candidates[keep_handler][{1'b1, keep_way}] <= 1'b0;
      end
      if (age_result_valid) begin
        if (phase[age_result_handler] == PH_RELOC_PROBE) begin
          if (age_result_cached) begin
            reloc_next(age_result_handler);
          end else begin
            phase[age_result_handler] <= PH_CTX_REQ;
          end
        end else if (moving[age_result_handler] && age_result_cached) begin
          stash_next[age_result_handler] <= stash_next[age_result_handler] + 1'b1;
          phase[age_result_handler] <= PH_AGE_NEXT;
        end else if (age_result_cached) begin
          candidates[age_result_handler][{1'b0, flow_index[age_result_handler][1:0]}] <= 1'b0;
          candidates[age_result_handler][{
            1'b1, flow_index[age_result_handler][1:0]
          }] <= age_result_evict;
          phase[age_result_handler] <= PH_AGE_NEXT;
        end else begin
          phase[age_result_handler] <= PH_CTX_REQ;
        end
      end
      if (flush_insert_valid && flush_insert_take) begin
        handler_attached[flush_owner] <= 1'b1;
        slot[flush_owner] <= flush_insert_slot;
        slot_ready[flush_owner] <= flush_insert_ready;
        phase[flush_owner] <= PH_READY;
      end
      if (flush_retry) begin
        phase[flush_owner] <= PH_DISPATCH;
      end

      // Stash search result
      if (stash_found_valid) begin
        if (stash_hit) begin
          flow_index[stash_found_handler] <= stash_hit_flow;
          stash_next[stash_found_handler] <= stash_hit_after;
          phase[stash_found_handler] <= PH_CTX_REQ;
        end else begin
          stash_done[stash_found_handler] <= 1'b1;
          phase[stash_found_handler] <= PH_EVAL;
        end
      end

      // Drains. A drain handler holds no bucket, so nobody waits for it.
      if (drain_alloc_valid) begin
        take_handler(drain_handler, 1'b1, PH_DRAIN, {H{1'b0}}, new_bucket_a, new_bucket_b, 1'b1,
                     1'b1, 1'b1, 1'b1, 1'b0, 1'b0, 1'b1);
        slot[drain_handler] <= drain_slot;
      end
      if (drain_hold_valid) begin
        phase[drain_handler] <= PH_DRAIN;
      end
      if (drain_release_valid) begin
        phase[drain_handler] <= PH_DISPATCH;
      end

      // FILL, victim, invalidation, directory B and free
      if (fill_sent) begin
        phase[fill_sent_handler] <= PH_DISPATCH;
      end
      if (slot_ready_valid) begin
        slot_ready[slot_ready_handler] <= 1'b1;
      end
      // The entry can take the invalidation of a failed handler again before the first one's
      // result is applied, so only a result for a handler still in PH_FAIL counts
      if (inv_done_valid && (phase[inv_done_handler] == PH_FAIL)) begin
        inv_done[inv_done_handler] <= 1'b1;
        phase[inv_done_handler] <= PH_FAIL_DISPATCH;
      end
      if (b_dir_valid) begin
        dir_write_out[b_dir_handler] <= 1'b0;
      end
      if (release_valid) begin
        active[release_handler] <= 1'b0;
        gen[release_handler] <= gen[release_handler] + {{(GEN_W - 1) {1'b0}}, 1'b1};
        phase[release_handler] <= PH_IDLE;
      end
    end
  end

  // A static beat arriving in the same cycle has the key RAM, and the FILL tries again
  assign fill_read   = act_valid && (act_phase == PH_READY) && !key_ram_rd;

  // Another handler may have taken the last stash entry since this one decided on the stash
  assign stash_lost  = act_stash_insert && !stash_free_any;
  assign insert_read = act_valid && (act_phase == PH_INSERT) && !stash_lost;
  // ---------------------------------------------------------------------------
  // Context beats and the FILL token
  mw_flw_fill #(
      .HANDLERS(HANDLERS)
  ) u_fill (
      .clk         (clk),
      .rst_n       (rst_n),
      .beat_valid  (rsp_ctx),
      .beat_handler(rsp),
      .beat_second (rsp_beat_one),
      .beat_data   (mem_rdat_data),
      .read_valid  (fill_read),
      .read_handler(act),
      .read_slot   (act_slot),
      .read_flow   (act_flow),
      .read_epoch  (act_epoch),
      .read_found  (act_found),
      .read_flush  (act_flush),
      .read_none   (act_flush_none),
      .copy_read   (copy_read),
      .copy_data   (copy_data),
      .key_data    (key_ram_data),
      .tick        (tick),
      .fill_loading(fill_loading),
      .fill_valid  (fill_valid),
      .fill_ready  (fill_ready),
      .fill_slot   (fill_slot),
      .fill_flow   (fill_flow),
      .fill_handler(fill_handler),
      .fill_data   (fill_data),
      .fill_epoch  (fill_epoch),
      .fill_tick   (fill_tick),
      .fill_new    (fill_new),
      .fill_has_set(fill_has_set),
      .fill_closed (fill_closed),
      .fill_flush  (fill_flush),
      .fill_none   (fill_none),
      .fill_last   (fill_last)
  );

  // Directory lines, stash and directory writes
  wire [DRAM_ADDR_W-1:0] dir_write_addr;
  wire [MEM_TAG_W-1:0] dir_write_tag;
  wire [LINE_W-1:0] dir_write_line;

  mw_flw_dir #(
      .SLOTS        (SLOTS),
      .HANDLERS     (HANDLERS),
      .STASH_ENTRIES(STASH_ENTRIES)
  ) u_dir (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .search_valid          (act_valid && (act_phase == PH_STASH)),
      .search_handler        (act),
      .search_fingerprint    (act_fingerprint),
      .search_from           (act_stash_next),
      .found_valid           (stash_found_valid),
      .found_handler         (stash_found_handler),
      .found_hit             (stash_hit),
      .found_flow            (stash_hit_flow),
      .found_after           (stash_hit_after),
      .stash_free_any        (stash_free_any),
      .stash_free_flow       (stash_free_flow),
      .table_size            (table_size),
      .entry_index           (flush_entry_index),
      .entry_valid           (flush_entry_valid),
      .entry_set             (flush_entry_set),
      .entry_bucket          (flush_entry_bucket),
      .entry_bucket_b        (flush_entry_bucket_b),
      .move_search_valid     (move_search),
      .move_search_handler   (act),
      .move_search_bucket    (act_bucket_a),
      .move_search_from      (act_stash_next),
      .move_found_valid      (move_found_valid),
      .move_found_handler    (move_found_handler),
      .move_found_hit        (move_found_hit),
      .move_found_entry      (move_found_entry),
      .move_found_fingerprint(move_found_fingerprint),
      .move_found_set        (move_found_set),
      .stash_free_valid      (stash_free_valid),
      .stash_free_entry      (stash_next[b_dir_handler][S_W-1:0]),
      .line_valid            (rsp_dir),
      .line_handler          (rsp),
      .line_second           (line_b[rsp]),
      .line_data             (mem_rdat_data[LINE_W-1:0]),
      .insert_read           (insert_read),
      .insert_handler        (act),
      .insert_to_stash       (act_stash_insert),
      .insert_second         (act_insert_b),
      .insert_bucket_a       (act_bucket_a),
      .insert_bucket_b       (act_bucket_b),
      .insert_flow           (act_insert_flow),
      .insert_fingerprint    (act_fingerprint),
      .insert_set            (act_slot[2+:SET_W]),
      .insert_loading        (insert_loading),
      .clear_read            (clear_read),
      .clear_ways            (act_candidates[7:4]),
      .clear_move            (act_moving),
      .clear_move_way        (act_freed_way),
      .clear_move_entry      (act_stash_next[S_W-1:0]),
      .reloc_read            (reloc_read),
      .reloc_second          (reloc_index[2]),
      .reloc_way             (reloc_index[1:0]),
      .reloc_cand_valid      (reloc_cand_valid),
      .reloc_cand_recorded   (reloc_cand_recorded),
      .reloc_cand_other      (reloc_cand_other),
      .reloc_cand_fp         (reloc_cand_fp),
      .reloc_cand_set        (reloc_cand_set),
      .reloc_line_valid      (rsp_reloc),
      .reloc_write           (act_valid && (act_phase == PH_RELOC_LINE)),
      .reloc_bucket          (reloc_bucket),
      .reloc_from            (reloc_from),
      .reloc_fp              (reloc_fp),
      .reloc_set             (reloc_set),
      .reloc_free            (reloc_free),
      .way_read              (way_read),
      .way_handler           (act),
      .way_data              (way_line),
      .dir_write_valid       (dir_write_valid),
      .dir_write_addr        (dir_write_addr),
      .dir_write_tag         (dir_write_tag),
      .dir_write_line        (dir_write_line),
      .dir_write_take        (dir_write_take),
      .dir_base              (dir_base),
      .buckets_log2          (buckets_log2)
  );

  mw_flw_write #(
      .HANDLERS      (HANDLERS),
      .PENDING_EVICTS(PENDING_EVICTS),
      .STASH_ENTRIES (STASH_ENTRIES)
  ) u_write (
      .clk              (clk),
      .rst_n            (rst_n),
      .dir_write_valid  (dir_write_valid),
      .dir_write_addr   (dir_write_addr),
      .dir_write_tag    (dir_write_tag),
      .dir_write_line   (dir_write_line),
      .dir_write_take   (dir_write_take),
      .dir_done_valid   (b_dir_valid),
      .dir_done_handler (b_dir_handler),
      .copy_load        (copy_loading),
      .copy_addr        (ctx_base + {{(DRAM_ADDR_W - IX_W - 7) {1'b0}}, copy_flow, 7'd0}),
      .copy_tag         (copy_tag_wide[MEM_TAG_W-1:0]),
      .copy_data        (copy_data),
      .copy_busy        (copy_busy),
      .lookup_flow      (act_flow),
      .lookup_hit       (act_pev_hit),
      .pev_alloc_valid  (pev_alloc_valid),
      .pev_alloc_flow   (pev_alloc_flow),
      .pev_alloc_static (pev_alloc_static),
      .pev_alloc_discard(pev_alloc_discard),
      .pev_alloc_handler(pev_alloc_handler),
      .pev_alloc_way    (pev_alloc_way),
      .keep_valid       (keep_valid),
      .keep_handler     (keep_handler),
      .keep_way         (keep_way),
      .pev_room         (pev_room),
      .pev_discard_any  (pev_discard_any),
      .ev_valid         (ev_valid),
      .ev_ready         (ev_ready),
      .ev_flow          (ev_flow),
      .ev_ctx           (ev_ctx),
      .ev_static_dirty  (ev_static_dirty),
      .mem_wr_valid     (mem_wr_valid),
      .mem_wr_ready     (mem_wr_ready),
      .mem_wr_addr      (mem_wr_addr),
      .mem_wr_len       (mem_wr_len),
      .mem_wr_tag       (mem_wr_tag),
      .mem_wdat_valid   (mem_wdat_valid),
      .mem_wdat_ready   (mem_wdat_ready),
      .mem_wdat_data    (mem_wdat_data),
      .mem_wdat_last    (mem_wdat_last),
      .mem_b_valid      (mem_b_valid),
      .mem_b_tag        (mem_b_tag),
      .mem_b_err        (mem_b_err),
      .dir_base         (dir_base),
      .ctx_base         (ctx_base),
      .stash_base       (stash_base),
      .buckets_log2     (buckets_log2),
      .flow_start       (flow_start),
      .sweep_done       (sweep_done),
      .write_error      (write_error)
  );

  // ---------------------------------------------------------------------------
  // DRAM reads and their decode
  mw_flw_read #(
      .HANDLERS     (HANDLERS),
      .STASH_ENTRIES(STASH_ENTRIES)
  ) u_read (
      .clk              (clk),
      .rst_n            (rst_n),
      .req_dir_a        (act_valid && (act_phase == PH_DIR_A)),
      .req_dir_b        (act_valid && (act_phase == PH_DIR_B)),
      .req_ctx          (act_valid && (act_phase == PH_CTX_REQ) && !act_pev_hit),
      .req_set          (act_valid && (act_phase == PH_SET_REQ)),
      .req_dir_o        (act_valid && (act_phase == PH_RELOC_DIR)),
      .reloc_bucket     (reloc_bucket),
      .act              (act),
      .act_bucket_a     (act_bucket_a),
      .act_bucket_b     (act_bucket_b),
      .act_flow         (act_flow),
      .act_set_lines    (act_set_lines),
      .table_size       (table_size),
      .rdq_room         (rdq_room),
      .mem_rd_valid     (mem_rd_valid),
      .mem_rd_ready     (mem_rd_ready),
      .mem_rd_addr      (mem_rd_addr),
      .mem_rd_len       (mem_rd_len),
      .mem_rd_tag       (mem_rd_tag),
      .mem_rdat_valid   (mem_rdat_valid),
      .mem_rdat_data    (mem_rdat_data),
      .mem_rdat_tag     (mem_rdat_tag),
      .mem_rdat_free    (mem_rdat_free),
      .rsp              (rsp),
      .rsp_fingerprint  (fingerprint[rsp]),
      .rsp_flush        (flush[rsp]),
      .rsp_set          (rsp_set),
      .rsp_set_line     (set_line[rsp]),
      .line_match       (line_match),
      .line_count       (line_count),
      .line_free        (line_free),
      .rsp_set_lines    (rsp_set_lines),
      .key_write        (alloc_valid),
      .key_write_handler(alloc_handler),
      .key_write_key    (alloc_key),
      .key_ram_rd       (key_ram_rd),
      .fill_read        (fill_read),
      .key_ram_data     (key_ram_data),
      .key_check        (key_check),
      .key_check_handler(key_check_handler),
      .key_match        (key_match),
      .flush_key        (flush_key),
      .tick             (tick),
      .idle_timeout     (idle_timeout),
      .close_timeout    (close_timeout),
      .beat_idle        (beat_idle),
      .beat_movable     (beat_movable),
      .stg_valid        (stg_valid),
      .stg_handler      (stg_handler),
      .stg_line         (stg_line),
      .stg_data         (stg_data),
      .dir_base         (dir_base),
      .ctx_base         (ctx_base),
      .set_base         (set_base),
      .stash_base       (stash_base)
  );

  // Aging visits and move-back
  mw_flw_visit #(
      .SLOTS        (SLOTS),
      .HANDLERS     (HANDLERS),
      .STASH_ENTRIES(STASH_ENTRIES),
      .MOVE_BACK    (MOVE_BACK)
  ) u_visit (
      .clk(clk),
      .rst_n(rst_n),
      .act_valid(act_valid),
      .act(act),
      .act_age_next(act_valid && (act_phase == PH_AGE_NEXT)),
      .act_age_write(act_valid && (act_phase == PH_AGE_WRITE)),
      .act_move_search(act_valid && (act_phase == PH_MOVE_SEARCH)),
      .act_move_copy(act_valid && (act_phase == PH_MOVE_COPY)),
      .act_ctx_req(act_valid && (act_phase == PH_CTX_REQ)),
      .act_ctx_done(act_valid && (act_phase == PH_CTX_DONE)),
      .act_age(act_age),
      .act_error(act_error_seen),
      .act_pev_hit(act_pev_hit),
      .act_candidates(act_candidates),
      .act_bucket_a(act_bucket_a),
      .act_has_todo(act_has_todo),
      .act_has_freed(act_has_freed),
      .act_freed_way(act_freed_way),
      .act_move_tried(act_move_tried),
      .act_age_idle(act_age_idle),
      .act_move_ok(act_move_ok),
      .visit_take(visit_take),
      .free_index(free_index),
      .age_find(age_find),
      .age_pick_valid(age_pick_valid),
      .age_pick(age_pick),
      .age_op_take(age_op_take),
      .age_result_valid(age_result_valid),
      .age_result_handler(age_result_handler),
      .age_result_cached(age_result_cached),
      .beat_visit(rsp_ctx && rsp_beat_one && (age[rsp] || (reloc_claim && (reloc_owner == rsp)))),
      .rsp(rsp),
      .beat_idle(beat_idle),
      .beat_movable(beat_movable),
      .way_read(way_read),
      .clear_read(clear_read),
      .way_line(way_line),
      .way_loading(way_loading),
      .way_loading_handler(way_loading_handler),
      .way_loading_way(way_loading_way),
      .way_slot(way_slot),
      .move_search(move_search),
      .move_found_valid(move_found_valid),
      .move_found_handler(move_found_handler),
      .move_found_hit(move_found_hit),
      .move_found_entry(move_found_entry),
      .move_found_set(move_found_set),
      .move_found_flow(move_found_flow),
      .move_slot(move_slot),
      .move_busy(move_busy),
      .moving(moving),
      .copy_read(copy_read),
      .copy_reloc(act_valid && (act_phase == PH_RELOC_COPY)),
      .copy_reloc_flow({reloc_bucket, reloc_free}),
      .copy_loading(copy_loading),
      .copy_handler(copy_handler),
      .copy_flow(copy_flow),
      .b_dir_valid(b_dir_valid),
      .b_dir_handler(b_dir_handler),
      .b_dir_dispatch(phase[b_dir_handler] == PH_DISPATCH),
      .stash_free_valid(stash_free_valid),
      .table_size(table_size)
  );

  // ---------------------------------------------------------------------------
  // Events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_new <= 1'b0;
      event_full <= 1'b0;
      event_dram_err <= 1'b0;
      event_stash <= 1'b0;
    end else begin
      event_new <= insert_read;
      event_full <= (act_valid && (act_phase == PH_EVAL) && !act_error_seen &&
                     !act_has_candidate && act_table_full &&
                     !(act_overflow_seen && !act_stash_done) &&
                     !((RELOCATE != 0) && !act_reloc_done) && !stash_free_any) ||
          (act_valid && (act_phase == PH_INSERT) && stash_lost);
      event_stash <= insert_read && act_stash_insert;
      event_dram_err <= (mem_rdat_valid && mem_rdat_err) || write_error;
    end
  end

endmodule
