// Flow table: context cache, miss handlers and park buffer
//
// A START looks up its flow in the 4-way cache set taken from the first hash, with a full-key
// compare. A hit leaves at once with its slot. A miss takes a victim way and a miss handler,
// and the packet parks until the handler's FILL has left; later packets of that flow park
// behind it. Parked packets re-enter the pipeline as START and END pairs, so the stream stays
// packet-serial, and tokens are sent only between packets.
module mw_flw (
    clk,
    rst_n,
    up_valid,
    up_ready,
    up_type,
    up_slot,
    up_flow,
    up_tag,
    up_data,
    dn_valid,
    dn_ready,
    dn_type,
    dn_slot,
    dn_flow,
    dn_tag,
    dn_data,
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
    ev_slot,
    ev_flow,
    ev_ctx,
    ev_static_dirty,
    stg_valid,
    stg_handler,
    stg_line,
    stg_data,
    stage_done_valid,
    stage_done_handler,
    drain_valid,
    drain_kind,
    drain_slot,
    drain_flow,
    drain_free_count,
    flush_valid,
    flush_ready,
    flush_flow,
    flush_kind,
    park_credit,
    dir_base,
    ctx_base,
    set_base,
    stash_base,
    buckets_log2,
    flow_start,
    tick,
    idle_timeout,
    close_timeout,
    aging_rate,
    init_done,
    evt
);
  parameter integer SLOTS = 8192;
  parameter integer HANDLERS = 64;
  parameter integer PARK_ENTRIES = 256;
  parameter integer PENDING_EVICTS = 64;
  parameter integer STASH_ENTRIES = 256;
  // Relocation of a resident to its other bucket when both buckets and the stash are full
  parameter integer RELOCATE = 1;

  // Count STARTs in flight to mw_tro per slot, which needs mw_tro's DRAIN_PASS messages
  parameter integer DRAINS = 1;
  parameter integer INFLIGHT_ENTRIES = 32;
  // Handlers that only drain marks may take, one for each drain entry of mw_tro
  parameter integer MARK_HANDLERS = 4;

  `include "mw_stream.vh"
  `include "mw_ctx.vh"
  `include "mw_mem_if.vh"

  input wire clk;
  input wire rst_n;

  // Records from mw_hcl
  input wire up_valid;
  output wire up_ready;
  input wire [REC_TYPE_W-1:0] up_type;
  input wire [REC_SLOT_W-1:0] up_slot;
  input wire [REC_FLOW_W-1:0] up_flow;
  input wire [REC_TAG_W-1:0] up_tag;
  input wire [REC_DATA_W-1:0] up_data;

  // Records to mw_tro
  output wire dn_valid;
  input wire dn_ready;
  output wire [REC_TYPE_W-1:0] dn_type;
  output wire [REC_SLOT_W-1:0] dn_slot;
  output wire [REC_FLOW_W-1:0] dn_flow;
  output wire [REC_TAG_W-1:0] dn_tag;
  output wire [REC_DATA_W-1:0] dn_data;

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

  // Evicted contexts from mw_vdt
  input wire ev_valid;
  output wire ev_ready;
  input wire [REC_SLOT_W-1:0] ev_slot;
  input wire [REC_FLOW_W-1:0] ev_flow;
  input wire [CTX_W-1:0] ev_ctx;
  input wire ev_static_dirty;

  // Matched-set lines to the mw_rul staging buffer
  output wire stg_valid;
  output wire [5:0] stg_handler;
  output wire [1:0] stg_line;
  output wire [DRAM_DATA_W-1:0] stg_data;

  // Draining flows and flushes from mw_tro
  input wire stage_done_valid;
  input wire [5:0] stage_done_handler;
  input wire drain_valid;
  input wire [DRAIN_KIND_W-1:0] drain_kind;
  input wire [REC_SLOT_W-1:0] drain_slot;
  input wire [REC_FLOW_W-1:0] drain_flow;
  // Marks applied here whose handler is free again, zero to two a cycle
  output reg [1:0] drain_free_count;
  input wire flush_valid;
  output wire flush_ready;
  input wire [REC_FLOW_W-1:0] flush_flow;
  input wire [FL_KIND_W-1:0] flush_kind;

  // One park credit back to mw_prs
  output reg park_credit;

  // Configuration
  input wire [DRAM_ADDR_W-1:0] dir_base;
  input wire [DRAM_ADDR_W-1:0] ctx_base;
  input wire [DRAM_ADDR_W-1:0] set_base;
  input wire [DRAM_ADDR_W-1:0] stash_base;
  input wire [4:0] buckets_log2;
  input wire flow_start;
  input wire [15:0] tick;
  input wire [15:0] idle_timeout;
  input wire [15:0] close_timeout;
  input wire [15:0] aging_rate;

  output wire init_done;
  output wire [7:0] evt;

  localparam integer H = HANDLERS;
  localparam integer H_W = (HANDLERS > 1) ? $clog2(HANDLERS) : 1;
  localparam integer P_W = (PARK_ENTRIES > 1) ? $clog2(PARK_ENTRIES) : 1;
  localparam integer SETS = SLOTS / 4;
  localparam integer SET_W = $clog2(SETS);
  localparam integer GEN_W = 4;
  localparam integer IX_W = REC_FLOW_W;
  localparam integer BKT_W = IX_W - 2;

  // Slot information and pipeline operations
  `include "mw_flw_defs.vh"

  localparam [7:0] RETRY_BACKOFF = 8'd15;

  // Park lists: one per handler, then the wait list
  localparam integer L_W = $clog2(HANDLERS + 1);
  localparam [L_W-1:0] WAIT_LIST = HANDLERS[L_W-1:0];

  // Table layout registers. The size and bases are static once FLOW_START is written, so we
  // register them with the FLOW_START pulse, and every mask and bound taken from them starts
  // at a flop instead of the input delay of the port.
  reg [4:0] table_log2;
  reg [DRAM_ADDR_W-1:0] table_dir_base;
  reg [DRAM_ADDR_W-1:0] table_ctx_base;
  reg [DRAM_ADDR_W-1:0] table_set_base;
  reg [DRAM_ADDR_W-1:0] table_stash_base;
  reg table_start;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_log2 <= 5'd0;
      table_dir_base <= {DRAM_ADDR_W{1'b0}};
      table_ctx_base <= {DRAM_ADDR_W{1'b0}};
      table_set_base <= {DRAM_ADDR_W{1'b0}};
      table_stash_base <= {DRAM_ADDR_W{1'b0}};
      table_start <= 1'b0;
    end else begin
      table_log2 <= buckets_log2;
      table_dir_base <= dir_base;
      table_ctx_base <= ctx_base;
      table_set_base <= set_base;
      table_stash_base <= stash_base;
      table_start <= flow_start;
    end
  end

  // ---------------------------------------------------------------------------
  // Miss handlers, park buffer, init
  wire [H-1:0] handler_active;
  wire [H*GEN_W-1:0] handler_gen;
  wire [H*REC_SLOT_W-1:0] handler_slot;
  wire [H-1:0] handler_new;
  wire [H-1:0] handler_fail;
  wire [H-1:0] handler_dram_err;
  wire [H-1:0] handler_replay;
  wire [H-1:0] handler_draining;
  wire [H-1:0] handler_done;
  wire [H-1:0] handler_inv_req;
  wire [H-1:0] handler_filling;
  wire [H-1:0] handler_attached;
  wire handler_free_any;
  wire [H_W-1:0] handler_free_index;
  wire handler_spare;

  // Results of the decision, one cycle late
  wire alloc_valid;
  wire [H_W-1:0] alloc_handler;
  wire [BKT_W-1:0] alloc_bucket_a;
  wire [BKT_W-1:0] alloc_bucket_b;
  wire [31:0] alloc_fingerprint;
  wire [REC_SLOT_W-1:0] alloc_slot;
  wire [EPOCH_W-1:0] alloc_epoch;
  wire [KEY_W-1:0] alloc_key;
  wire alloc_slot_ready;
  wire drain_alloc_valid;
  wire drain_hold_valid;
  wire drain_release_valid;
  wire [H_W-1:0] drain_handler_held;
  wire [REC_SLOT_W-1:0] drain_slot_held;
  wire flush_insert_take;
  wire [REC_SLOT_W-1:0] flush_insert_slot;
  wire flush_insert_ready;
  wire age_result_valid;
  wire [H_W-1:0] age_result_handler;
  wire age_result_cached;
  wire age_result_evict;
  wire inv_done_valid;
  wire [H_W-1:0] inv_done_handler;
  wire fill_valid;
  wire fill_ready;
  wire [REC_SLOT_W-1:0] fill_slot;
  wire [IX_W-1:0] fill_flow;
  wire [H_W-1:0] fill_handler;
  wire [CTX_W-1:0] fill_data;
  wire [EPOCH_W-1:0] fill_epoch;
  wire [CX_TICK_W-1:0] fill_tick;
  wire fill_new;
  wire fill_flush;
  wire fill_none;
  wire fill_last;
  wire fill_closed;
  wire pev_room;
  wire sweep_done;
  wire event_new;
  wire event_full;
  wire event_dram_err;
  wire event_stash;

  wire park_init_done;
  wire park_free_valid;
  wire [P_W-1:0] park_free_entry;
  wire [P_W:0] park_free_count;
  wire [H-1:0] list_empty;
  wire replay_valid;
  wire replay_end;
  // The top bit only marks the wait list, which replay_wait gives
  /* verilator lint_off UNUSEDSIGNAL */
  wire [L_W-1:0] replay_list;
  /* verilator lint_on UNUSEDSIGNAL */
  wire replay_wait;
  wire [P_W-1:0] replay_entry;
  wire [H_W-1:0] replay_handler = replay_list[H_W-1:0];
  wire [REC_SLOT_W-1:0] replay_slot;
  wire [REC_DATA_W-1:0] replay_data;

  wire s1_room;
  wire clear_done;
  wire running = clear_done && park_init_done && sweep_done;
  assign init_done = running;

  // ---------------------------------------------------------------------------
  // FLUSH requests
  wire [IX_W-1:0] flush_request_flow;
  wire [FL_KIND_W-1:0] flush_request_kind;
  wire flush_alloc_req;
  wire flush_alloc_take;
  wire flush_retry;
  wire flush_op_valid;
  wire flush_op_ready;
  wire flush_op_insert;
  wire [H_W-1:0] flush_op_handler;
  wire [SET_W-1:0] flush_op_set;
  wire [KEY_W-1:0] flush_key;
  wire flush_find_valid;
  wire flush_find_found;
  wire s2_flush_insert_valid;
  wire s2_flush_insert_take;
  wire flush_insert_valid;
  wire flush_record_sent;
  wire take_flush;
  wire flush_op_take;

  mw_flw_flush u_flush (
      .clk         (clk),
      .rst_n       (rst_n),
      .running     (running),
      .flush_valid (flush_valid),
      .flush_ready (flush_ready),
      .flush_flow  (flush_flow),
      .flush_kind  (flush_kind),
      .request_flow(flush_request_flow),
      .request_kind(flush_request_kind),
      .alloc_req   (flush_alloc_req),
      .alloc_take  (flush_alloc_take),
      .retry       (flush_retry),
      .op_valid    (flush_op_valid),
      .op_ready    (flush_op_ready),
      .op_take     (flush_op_take),
      .op_done     (flush_find_valid || flush_insert_valid),
      .record_sent (flush_record_sent)
  );

  // Aging visits
  localparam integer VISITS = (HANDLERS >= 16) ? 8 : HANDLERS / 2;
  wire visit_req;
  wire [BKT_W-1:0] visit_bucket;
  wire visit_take;
  wire visit_skip;
  wire visit_done;
  wire age_op_valid;
  wire [H_W-1:0] age_op_handler;
  wire [REC_SLOT_W-1:0] age_op_slot;
  wire [IX_W-1:0] age_op_flow;
  wire age_op_probe;
  wire s2_age_result_valid;
  wire s2_age_result_cached;
  wire s2_age_result_evict;
  wire take_age;

  mw_flw_age #(
      .VISITS(VISITS),
      .BKT_W (BKT_W)
  ) u_age (
      .clk         (clk),
      .rst_n       (rst_n),
      .running     (running),
      .tick        (tick),
      .aging_rate  (aging_rate),
      .buckets_log2(table_log2),
      .visit_req   (visit_req),
      .visit_bucket(visit_bucket),
      .visit_take  (visit_take),
      .visit_skip  (visit_skip),
      .visit_done  (visit_done)
  );


  // ---------------------------------------------------------------------------
  // Pipeline entry: upstream records, replayed records and invalidations. Switching only
  // happens between packets, so the pipeline stays packet-serial.
  reg up_open;
  reg replay_open;
  wire inv_any;
  wire [H_W-1:0] inv_handler;

  mw_ffs #(
      .N    (H),
      .IDX_W(H_W)
  ) u_inv_ffs (
      .vec  (handler_inv_req),
      .found(inv_any),
      .index(inv_handler)
  );

  // The wait list head is looked up again while a handler is free, and after a lookup that
  // left it at the head, only once a pause has passed
  reg [7:0] retry_wait;
  wire retry_done;
  wire s2_retry_stay;
  wire wait_ready = (retry_wait == 8'd0) && handler_spare;

  // DRAIN_MARK and DRAIN_END wait in a queue for the pipeline, and a mark that found no free
  // handler is tried again after a pause. The slot of a queued mark is kept from being a
  // victim, because the DRAIN_PASS messages behind the mark take effect at once.
  localparam integer DQ = 16;
  localparam integer DQ_W = 4;
  localparam [DQ_W-1:0] DQ_ONE = 1;
  wire drain_push = (DRAINS != 0) && drain_valid && (drain_kind != DRAIN_PASS);
  wire drain_pop;
  reg [DQ-1:0] drain_used;
  reg [DQ-1:0] drain_is_mark;
  reg [REC_SLOT_W-1:0] drain_queue_slot[0:DQ-1];
  reg [DQ_W-1:0] drain_first;
  reg [DQ_W-1:0] drain_next;
  reg drain_busy;
  reg [7:0] drain_wait;
  wire drain_done;
  wire drain_stay;
  wire drain_alloc;
  wire drain_hold;
  wire drain_release;
  wire drain_stale;
  wire [H_W-1:0] drain_handler;
  wire drain_decided;
  wire drain_room = !drain_used[drain_next];
  wire drain_head_valid = drain_used[drain_first];
  wire [REC_SLOT_W:0] drain_head = {drain_is_mark[drain_first], drain_queue_slot[drain_first]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_used  <= {DQ{1'b0}};
      drain_first <= {DQ_W{1'b0}};
      drain_next  <= {DQ_W{1'b0}};
    end else begin
      if (drain_pop) begin
        drain_used[drain_first] <= 1'b0;
        drain_first <= drain_first + DQ_ONE;
      end
      if (drain_push && drain_room) begin
        drain_used[drain_next] <= 1'b1;
        drain_next <= drain_next + DQ_ONE;
      end
    end
  end

  always @(posedge clk) begin
    if (drain_push && drain_room) begin
      drain_is_mark[drain_next] <= (drain_kind == DRAIN_MARK);
      drain_queue_slot[drain_next] <= drain_slot;
    end
  end

  // Ways of the decision stage's set named by a queued mark
  wire [SET_W-1:0] s2_set;
  reg [3:0] drain_marked;
  integer i7;
  always @* begin
    drain_marked = 4'd0;
    for (i7 = 0; i7 < DQ; i7 = i7 + 1) begin
      if (drain_used[i7] && drain_is_mark[i7] && (drain_queue_slot[i7][2+:SET_W] == s2_set)) begin
        drain_marked[drain_queue_slot[i7][1:0]] = 1'b1;
      end
    end
  end

  wire drain_ready = drain_head_valid && !drain_busy && (drain_wait == 8'd0);
  wire boundary = !up_open && !replay_open;
  wire take_inv = running && boundary && inv_any;
  wire take_drain = running && boundary && !inv_any && drain_ready;
  assign take_flush = running && boundary && !inv_any && !drain_ready && flush_op_ready;
  assign take_age = running && boundary && !inv_any && !drain_ready && !flush_op_ready &&
      age_op_valid;
  wire boundary_free = boundary && !inv_any && !drain_ready && !flush_op_ready && !age_op_valid;
  // No replay starts while a drain hold waits in the decision register, because the held
  // handler still shows as replaying for that cycle
  wire take_replay = running && (replay_open || (boundary_free && !drain_hold_valid)) &&
      replay_valid;
  wire take_up = running && (up_open || (boundary_free && !replay_valid));
  wire in_valid = take_inv || take_drain || take_flush || take_age || take_replay ||
      (take_up && up_valid);
  wire accept = in_valid && s1_room;
  assign flush_op_take = accept && take_flush;
  assign up_ready = take_up && s1_room;
  wire replay_ready = take_replay && s1_room;

  // Replayed packet outcome
  reg [H-1:0] handler_first;
  wire [REC_SLOT_W-1:0] replay_handler_slot = handler_slot[replay_handler*REC_SLOT_W+:REC_SLOT_W];
  wire replay_own = (replay_slot == replay_handler_slot);
  wire replay_fail = replay_own && handler_fail[replay_handler] && !replay_wait;
  wire replay_first = replay_own && handler_first[replay_handler] && !replay_wait;
  reg [ST_FLW_STAT_W-1:0] replay_status;

  always @* begin
    if (replay_fail) begin
      replay_status = handler_dram_err[replay_handler] ? FLW_DRAM_ERR : FLW_FULL;
    end else if (replay_first) begin
      replay_status = handler_new[replay_handler] ? FLW_NEW : FLW_FILLED;
    end else begin
      replay_status = FLW_HIT;
    end
  end

  reg [OP_W-1:0] in_op;
  reg [REC_DATA_W-1:0] in_data;
  reg [REC_SLOT_W-1:0] in_slot;
  reg [H_W-1:0] in_handler;
  reg [ST_FLW_STAT_W-1:0] in_status;
  reg in_has_slot;
  reg in_new;

  // Zero extension of the flush set to a slot number, upper bits unused
  /* verilator lint_off UNUSEDSIGNAL */
  wire [REC_SLOT_W+SET_W+1:0] flush_slot_wide = {{REC_SLOT_W{1'b0}}, flush_op_set, 2'b00};
  /* verilator lint_on UNUSEDSIGNAL */
  reg [REC_DATA_W-1:0] flush_op_data;
  always @* begin
    flush_op_data = {REC_DATA_W{1'b0}};
    flush_op_data[ST_KEY_LSB+:KEY_W] = flush_key;
  end

  always @* begin
    in_op = OP_START;
    in_data = up_data;
    in_slot = replay_slot;
    in_handler = replay_handler;
    in_status = replay_status;
    in_has_slot = !replay_fail;
    in_new = replay_first && handler_new[replay_handler] && !replay_fail;
    if (take_inv) begin
      in_op = OP_INVALIDATE;
      in_slot = handler_slot[inv_handler*REC_SLOT_W+:REC_SLOT_W];
      in_handler = inv_handler;
    end else if (take_drain) begin
      in_op   = OP_DRAIN;
      in_data = {REC_DATA_W{1'b0}};
      in_slot = drain_head[REC_SLOT_W-1:0];
      in_new  = drain_head[REC_SLOT_W];
    end else if (take_flush) begin
      in_op = flush_op_insert ? OP_FLUSH_INSERT : OP_FLUSH_FIND;
      in_data = flush_op_data;
      in_slot = flush_slot_wide[REC_SLOT_W-1:0];
      in_handler = flush_op_handler;
    end else if (take_age) begin
      in_op = OP_AGE;
      in_data = {{(REC_DATA_W - IX_W - 1) {1'b0}}, age_op_probe, age_op_flow};
      in_slot = age_op_slot;
      in_handler = age_op_handler;
    end else if (take_replay && replay_wait) begin
      in_op   = replay_end ? OP_RETRY_END : OP_RETRY_START;
      in_data = replay_data;
      in_slot = {{(REC_SLOT_W - P_W) {1'b0}}, replay_entry};
    end else if (take_replay) begin
      in_op   = replay_end ? OP_REPLAY_END : OP_REPLAY_START;
      in_data = replay_data;
    end else begin
      in_op = (up_type == REC_END) ? OP_END : OP_START;
    end
  end

  wire in_flow_packet = (in_data[ST_PSTAT_LSB+:ST_PSTAT_W] == PSTAT_OK) && in_data[ST_FLOWPKT_LSB];
  wire in_by_slot = (in_op == OP_INVALIDATE) || (in_op == OP_DRAIN) || (in_op == OP_FLUSH_FIND) ||
      (in_op == OP_FLUSH_INSERT) || (in_op == OP_AGE);
  wire in_set_read = (((in_op == OP_START) || (in_op == OP_RETRY_START)) && in_flow_packet) ||
      in_by_slot;
  wire [SET_W-1:0] in_set = in_by_slot ? in_slot[2+:SET_W] :
      in_data[ST_HASH1_LSB+HASH_W-SET_W+:SET_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up_open <= 1'b0;
      replay_open <= 1'b0;
    end else if (accept) begin
      if (take_up) begin
        up_open <= (in_op == OP_START);
      end
      if (take_replay) begin
        replay_open <= (in_op == OP_REPLAY_START) || (in_op == OP_RETRY_START);
      end
    end else if (retry_done && s2_retry_stay) begin
      replay_open <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 1 and 2
  wire s2_valid;
  wire s2_advance;
  wire [OP_W-1:0] s2_op;
  wire [REC_DATA_W-1:0] s2_data;
  wire [REC_SLOT_W-1:0] s2_slot;
  wire [H_W-1:0] s2_handler;
  wire [ST_FLW_STAT_W-1:0] s2_status;
  wire s2_has_slot;
  wire s2_new;
  wire s2_start;
  wire s2_lookup;
  wire [REC_SLOT_W-1:0] s2_lookup_slot;
  wire s2_park;
  wire [H_W-1:0] s2_park_handler;
  wire s2_miss;
  wire s2_dispatch_hit;
  wire s2_wait_join;
  wire [P_W-1:0] s2_entry;
  wire [3:0] way_busy;
  wire victim_evict;
  wire [KEY_W-1:0] victim_key;
  wire [SI_W-1:0] si_rd_data;
  wire [4*SI_W-1:0] si_way_data;
  wire [3:0] s2_flush_ways;
  wire cur_parked;
  wire [P_W-1:0] cur_entry;
  wire [REC_SLOT_W-1:0] cur_slot;
  wire cur_has_slot;
  wire s2_alloc_valid;
  wire [BKT_W-1:0] s2_alloc_bucket_a;
  wire [BKT_W-1:0] s2_alloc_bucket_b;
  wire [31:0] s2_alloc_fingerprint;
  wire [4*H_W-1:0] s2_way_handlers;
  wire s2_reads_set;
  wire decision_held;
  wire free_pop;
  wire s3_room;
  wire fill_pick;
  wire fill_take;

  mw_flw_lookup #(
      .SLOTS       (SLOTS),
      .HANDLERS    (HANDLERS),
      .PARK_ENTRIES(PARK_ENTRIES)
  ) u_lookup (
      .clk(clk),
      .rst_n(rst_n),
      .s1_room(s1_room),
      .clear_done(clear_done),
      .s2_valid(s2_valid),
      .s2_advance(s2_advance),
      .s2_op(s2_op),
      .s2_data(s2_data),
      .s2_slot(s2_slot),
      .s2_handler(s2_handler),
      .s2_status(s2_status),
      .s2_has_slot(s2_has_slot),
      .s2_new(s2_new),
      .s2_start(s2_start),
      .s2_lookup(s2_lookup),
      .s2_lookup_slot(s2_lookup_slot),
      .s2_park(s2_park),
      .s2_park_handler(s2_park_handler),
      .s2_miss(s2_miss),
      .s2_dispatch_hit(s2_dispatch_hit),
      .s2_wait_join(s2_wait_join),
      .s2_retry_stay(s2_retry_stay),
      .s2_entry(s2_entry),
      .s2_set(s2_set),
      .way_busy(way_busy),
      .handler_replay(handler_replay & ~handler_fail),
      .handler_draining(handler_draining),
      .drain_done(drain_done),
      .drain_stay(drain_stay),
      .drain_alloc(drain_alloc),
      .drain_hold(drain_hold),
      .drain_release(drain_release),
      .drain_stale(drain_stale),
      .drain_handler(drain_handler),
      .s2_way_handlers(s2_way_handlers),
      .s2_reads_set(s2_reads_set),
      .victim_evict(victim_evict),
      .victim_key(victim_key),
      .si_rd_data(si_rd_data),
      .si_way_data(si_way_data),
      .s2_flush_ways(s2_flush_ways),
      .flush_insert_take(s2_flush_insert_take),
      .cur_parked(cur_parked),
      .cur_entry(cur_entry),
      .cur_slot(cur_slot),
      .cur_has_slot(cur_has_slot),
      .alloc_valid(s2_alloc_valid),
      .alloc_bucket_a(s2_alloc_bucket_a),
      .alloc_bucket_b(s2_alloc_bucket_b),
      .alloc_fingerprint(s2_alloc_fingerprint),
      .free_pop(free_pop),
      .accept(accept),
      .in_op(in_op),
      .in_data(in_data),
      .in_slot(in_slot),
      .in_handler(in_handler),
      .in_status(in_status),
      .in_has_slot(in_has_slot),
      .in_new(in_new),
      .in_flow_packet(in_flow_packet),
      .in_set_read(in_set_read),
      .in_set(in_set),
      .s3_room(s3_room),
      .decision_held(decision_held),
      .handler_active(handler_active),
      .handler_gen(handler_gen),
      .handler_free_any(handler_free_any),
      .handler_spare(handler_spare),
      .handler_free_index(handler_free_index),
      .pev_room(pev_room),
      .park_free_valid(park_free_valid),
      .park_free_entry(park_free_entry),
      .fill_pick(fill_pick && !fill_flush),
      .fill_take(fill_take && !fill_flush),
      .fill_slot(fill_slot),
      .fill_flow(fill_flow),
      .fill_epoch(fill_epoch),
      .fill_tick(fill_tick),
      .fill_new(fill_new),
      .fill_fresh(!fill_last),
      .fill_closed(fill_closed),
      .idle_timeout(idle_timeout),
      .close_timeout(close_timeout),
      .age_result_valid(s2_age_result_valid),
      .age_result_cached(s2_age_result_cached),
      .age_result_evict(s2_age_result_evict),
      .handler_slot(handler_slot),
      .handler_filling(handler_filling),
      .handler_attached(handler_attached),
      .buckets_log2(table_log2),
      .tick(tick)
  );

  // First replayed packet of each handler's own flow
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      handler_first <= {H{1'b0}};
    end else begin
      if (accept && take_replay && (in_op == OP_REPLAY_START) && replay_own) begin
        handler_first[replay_handler] <= 1'b0;
      end
      if (alloc_valid) begin
        handler_first[alloc_handler] <= 1'b1;
      end
      if (flush_alloc_take) begin
        handler_first[handler_free_index] <= 1'b1;
      end
      if (drain_alloc_valid) begin
        handler_first[drain_handler_held] <= 1'b0;
      end
    end
  end

  // Bounce queue: upstream packets set aside in order, retried one at a time from the head
  // Lookup result of the wait list head
  assign retry_done = s2_advance && (s2_op == OP_RETRY_START);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_wait <= 8'd0;
    end else if (retry_done && s2_retry_stay) begin
      retry_wait <= RETRY_BACKOFF;
    end else if (retry_wait != 8'd0) begin
      retry_wait <= retry_wait - 8'd1;
    end
  end

  // Drain message in the pipeline, and its result
  assign drain_decided = s2_advance && (s2_op == OP_DRAIN);
  assign drain_pop = drain_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_busy <= 1'b0;
      drain_wait <= 8'd0;
    end else begin
      if (accept && take_drain) begin
        drain_busy <= 1'b1;
      end else if (drain_decided) begin
        drain_busy <= 1'b0;
      end
      if (drain_decided && drain_stay) begin
        drain_wait <= RETRY_BACKOFF;
      end else if (drain_wait != 8'd0) begin
        drain_wait <= drain_wait - 8'd1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3 and the record output
  wire s3_valid;
  wire s3_advance;
  wire s3_start;
  wire s3_park;
  wire s3_wait;
  wire [H_W-1:0] s3_handler;
  wire [P_W-1:0] s3_entry;
  wire [REC_SLOT_W-1:0] s3_slot;
  wire [REC_DATA_W-1:0] s3_data;
  wire s3_age;
  wire append_valid;
  wire end_valid;
  wire pev_alloc_valid;
  wire slot_ready_valid;
  wire [H_W-1:0] head_handler;
  wire inflight_pass_unknown;

  mw_flw_out #(
      .SLOTS           (SLOTS),
      .HANDLERS        (HANDLERS),
      .PARK_ENTRIES    (PARK_ENTRIES),
      .DRAINS          (DRAINS),
      .INFLIGHT_ENTRIES(INFLIGHT_ENTRIES)
  ) u_out (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s2_advance           (s2_advance),
      .s2_op                (s2_op),
      .s2_data              (s2_data),
      .s2_slot              (s2_slot),
      .s2_handler           (s2_handler),
      .s2_status            (s2_status),
      .s2_has_slot          (s2_has_slot),
      .s2_new               (s2_new),
      .s2_park              (s2_park),
      .s2_park_handler      (s2_park_handler),
      .s2_miss              (s2_miss),
      .s2_wait_join         (s2_wait_join),
      .s2_retry_stay        (s2_retry_stay),
      .s2_entry             (s2_entry),
      .s2_set               (s2_set),
      .s2_lookup            (s2_lookup),
      .s2_lookup_slot       (s2_lookup_slot),
      .s2_flush_ways        (s2_flush_ways),
      .flush_insert_take    (s2_flush_insert_take),
      .victim_evict         (victim_evict),
      .victim_key           (victim_key),
      .age_result_evict     (s2_age_result_evict),
      .si_rd_data           (si_rd_data),
      .si_way_data          (si_way_data),
      .cur_parked           (cur_parked),
      .cur_slot             (cur_slot),
      .cur_has_slot         (cur_has_slot),
      .flush_request_flow   (flush_request_flow),
      .flush_request_kind   (flush_request_kind),
      .drain_valid          (drain_valid),
      .drain_kind           (drain_kind),
      .drain_slot           (drain_slot),
      .drain_marked         (drain_marked),
      .way_busy             (way_busy),
      .inflight_pass_unknown(inflight_pass_unknown),
      .s3_room              (s3_room),
      .s3_valid             (s3_valid),
      .s3_advance           (s3_advance),
      .s3_start             (s3_start),
      .s3_park              (s3_park),
      .s3_wait              (s3_wait),
      .s3_handler           (s3_handler),
      .s3_entry             (s3_entry),
      .s3_slot              (s3_slot),
      .s3_data              (s3_data),
      .s3_age               (s3_age),
      .append_valid         (append_valid),
      .end_valid            (end_valid),
      .pev_alloc_valid      (pev_alloc_valid),
      .flush_find_valid     (flush_find_valid),
      .flush_find_found     (flush_find_found),
      .flush_insert_valid   (s2_flush_insert_valid),
      .fill_valid           (fill_valid),
      .fill_ready           (fill_ready),
      .fill_pick            (fill_pick),
      .fill_take            (fill_take),
      .fill_slot            (fill_slot),
      .fill_flow            (fill_flow),
      .fill_handler         (fill_handler),
      .fill_data            (fill_data),
      .fill_flush           (fill_flush),
      .fill_none            (fill_none),
      .flush_record_sent    (flush_record_sent),
      .slot_ready_valid     (slot_ready_valid),
      .head_handler         (head_handler),
      .dn_valid             (dn_valid),
      .dn_ready             (dn_ready),
      .dn_type              (dn_type),
      .dn_slot              (dn_slot),
      .dn_flow              (dn_flow),
      .dn_tag               (dn_tag),
      .dn_data              (dn_data)
  );


  // ---------------------------------------------------------------------------
  // Handler free: done, list empty and no park of it in flight
  reg [H-1:0] park_busy;
  integer i9;
  always @* begin
    park_busy = {H{1'b0}};
    for (i9 = 0; i9 < 4; i9 = i9 + 1) begin
      if (s2_reads_set) begin
        park_busy[s2_way_handlers[i9*H_W+:H_W]] = 1'b1;
      end
    end
    if (drain_alloc_valid || drain_hold_valid || drain_release_valid) begin
      park_busy[drain_handler_held] = 1'b1;
    end
    if (s3_valid && s3_start && s3_park && !s3_wait) begin
      park_busy[s3_handler] = 1'b1;
    end
  end

  wire release_valid;
  wire [H_W-1:0] release_handler;

  mw_ffs #(
      .N    (H),
      .IDX_W(H_W)
  ) u_release_ffs (
      .vec  (handler_done & list_empty & ~park_busy),
      .found(release_valid),
      .index(release_handler)
  );

  wire s2_inv_done_valid = s2_advance && (s2_op == OP_INVALIDATE);

  // Marks whose handler is free again, for mw_tro's count of outstanding marks. A handler
  // taken by a mark stands for one of them, so a mark that holds a handler still releasing
  // for an older mark takes over its count, and the older mark is reported then. A stale
  // mark is reported a cycle after it is dropped, in step with the hold results.
  reg [H-1:0] handler_marked;
  reg mark_stale_held;
  wire marked_release = release_valid && handler_marked[release_handler];
  wire marked_hold = drain_hold_valid && handler_marked[drain_handler_held];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      handler_marked   <= {H{1'b0}};
      mark_stale_held  <= 1'b0;
      drain_free_count <= 2'd0;
    end else begin
      mark_stale_held <= drain_decided && s2_new && drain_stale;
      if (marked_release) begin
        handler_marked[release_handler] <= 1'b0;
      end
      if (drain_alloc_valid || drain_hold_valid) begin
        handler_marked[drain_handler_held] <= 1'b1;
      end
      drain_free_count <= {1'b0, marked_release} + {1'b0, marked_hold || mark_stale_held};
    end
  end

  // Decision register between stage 2 and the handler table

  mw_flw_decision #(
      .HANDLERS(HANDLERS)
  ) u_decision (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .s2_alloc_valid        (s2_alloc_valid),
      .s2_alloc_handler      (handler_free_index),
      .s2_alloc_bucket_a     (s2_alloc_bucket_a),
      .s2_alloc_bucket_b     (s2_alloc_bucket_b),
      .s2_alloc_fingerprint  (s2_alloc_fingerprint),
      .s2_alloc_slot         (s2_lookup_slot),
      .s2_alloc_epoch        (s2_data[ST_EPOCH_LSB+:EPOCH_W]),
      .s2_alloc_key          (s2_data[ST_KEY_LSB+:KEY_W]),
      .s2_alloc_slot_ready   (!victim_evict),
      .s2_drain_alloc_valid  (drain_decided && drain_alloc),
      .s2_drain_hold_valid   (drain_decided && drain_hold),
      .s2_drain_release_valid(drain_decided && drain_release),
      .s2_drain_handler      (drain_handler),
      .s2_drain_slot         (s2_slot),
      .s2_flush_insert_valid (s2_flush_insert_valid),
      .s2_flush_insert_take  (s2_flush_insert_take),
      .s2_flush_insert_slot  (s2_lookup_slot),
      .s2_flush_insert_ready (!victim_evict),
      .s2_age_result_valid   (s2_age_result_valid),
      .s2_age_result_handler (s2_handler),
      .s2_age_result_cached  (s2_age_result_cached),
      .s2_age_result_evict   (s2_age_result_evict),
      .s2_inv_done_valid     (s2_inv_done_valid),
      .s2_inv_done_handler   (s2_handler),
      .alloc_valid           (alloc_valid),
      .alloc_handler         (alloc_handler),
      .alloc_bucket_a        (alloc_bucket_a),
      .alloc_bucket_b        (alloc_bucket_b),
      .alloc_fingerprint     (alloc_fingerprint),
      .alloc_slot            (alloc_slot),
      .alloc_epoch           (alloc_epoch),
      .alloc_key             (alloc_key),
      .alloc_slot_ready      (alloc_slot_ready),
      .drain_alloc_valid     (drain_alloc_valid),
      .drain_hold_valid      (drain_hold_valid),
      .drain_release_valid   (drain_release_valid),
      .drain_handler         (drain_handler_held),
      .drain_slot            (drain_slot_held),
      .flush_insert_valid    (flush_insert_valid),
      .flush_insert_take     (flush_insert_take),
      .flush_insert_slot     (flush_insert_slot),
      .flush_insert_ready    (flush_insert_ready),
      .age_result_valid      (age_result_valid),
      .age_result_handler    (age_result_handler),
      .age_result_cached     (age_result_cached),
      .age_result_evict      (age_result_evict),
      .inv_done_valid        (inv_done_valid),
      .inv_done_handler      (inv_done_handler),
      .held                  (decision_held)
  );

  // Stage 2 can take the free handler with these operations
  wire alloc_near = s2_valid && ((s2_op == OP_START) || (s2_op == OP_RETRY_START) ||
                                 (s2_op == OP_DRAIN));

  mw_flw_miss #(
      .SLOTS         (SLOTS),
      .HANDLERS      (HANDLERS),
      .PENDING_EVICTS(PENDING_EVICTS),
      .STASH_ENTRIES (STASH_ENTRIES),
      .RELOCATE      (RELOCATE),
      .MARK_HANDLERS ((DRAINS != 0) ? MARK_HANDLERS : 0)
  ) u_miss (
      .clk                (clk),
      .rst_n              (rst_n),
      .alloc_valid        (alloc_valid),
      .alloc_handler      (alloc_handler),
      .alloc_bucket_a     (alloc_bucket_a),
      .alloc_bucket_b     (alloc_bucket_b),
      .alloc_fingerprint  (alloc_fingerprint),
      .alloc_slot         (alloc_slot),
      .alloc_epoch        (alloc_epoch),
      .alloc_key          (alloc_key),
      .alloc_slot_ready   (alloc_slot_ready),
      .alloc_near         (alloc_near),
      .flush_alloc_req    (flush_alloc_req),
      .flush_alloc_flow   (flush_request_flow),
      .flush_alloc_take   (flush_alloc_take),
      .flush_op_valid     (flush_op_valid),
      .flush_op_insert    (flush_op_insert),
      .flush_op_handler   (flush_op_handler),
      .flush_op_set       (flush_op_set),
      .flush_key          (flush_key),
      .flush_find_valid   (flush_find_valid),
      .flush_find_found   (flush_find_found),
      .flush_insert_valid (flush_insert_valid),
      .flush_insert_take  (flush_insert_take),
      .flush_insert_slot  (flush_insert_slot),
      .flush_insert_ready (flush_insert_ready),
      .flush_retry        (flush_retry),
      .visit_req          (visit_req),
      .visit_bucket       (visit_bucket),
      .visit_take         (visit_take),
      .visit_skip         (visit_skip),
      .visit_done         (visit_done),
      .age_op_valid       (age_op_valid),
      .age_op_handler     (age_op_handler),
      .age_op_slot        (age_op_slot),
      .age_op_flow        (age_op_flow),
      .age_op_probe       (age_op_probe),
      .age_op_take        (accept && take_age),
      .age_result_valid   (age_result_valid),
      .age_result_handler (age_result_handler),
      .age_result_cached  (age_result_cached),
      .age_result_evict   (age_result_evict),
      .idle_timeout       (idle_timeout),
      .close_timeout      (close_timeout),
      .drain_alloc_valid  (drain_alloc_valid),
      .drain_hold_valid   (drain_hold_valid),
      .drain_release_valid(drain_release_valid),
      .drain_handler      (drain_handler_held),
      .drain_slot         (drain_slot_held),
      .handler_draining   (handler_draining),
      .handler_active     (handler_active),
      .handler_gen        (handler_gen),
      .handler_slot       (handler_slot),
      .handler_new        (handler_new),
      .handler_fail       (handler_fail),
      .handler_dram_err   (handler_dram_err),
      .handler_replay     (handler_replay),
      .handler_done       (handler_done),
      .handler_inv_req    (handler_inv_req),
      .handler_filling    (handler_filling),
      .handler_attached   (handler_attached),
      .free_any           (handler_free_any),
      .free_index         (handler_free_index),
      .spare              (handler_spare),
      .slot_ready_valid   (slot_ready_valid),
      .slot_ready_handler (head_handler),
      .fill_valid         (fill_valid),
      .fill_ready         (fill_ready),
      .fill_slot          (fill_slot),
      .fill_flow          (fill_flow),
      .fill_handler       (fill_handler),
      .fill_data          (fill_data),
      .fill_epoch         (fill_epoch),
      .fill_tick          (fill_tick),
      .fill_new           (fill_new),
      .fill_flush         (fill_flush),
      .fill_none          (fill_none),
      .fill_last          (fill_last),
      .fill_closed        (fill_closed),
      .inv_done_valid     (inv_done_valid),
      .inv_done_handler   (inv_done_handler),
      .release_valid      (release_valid),
      .release_handler    (release_handler),
      .pev_alloc_valid    (pev_alloc_valid),
      .pev_alloc_flow     (si_rd_data[SI_FLOW+:IX_W]),
      .pev_alloc_static   (si_rd_data[SI_DIRTY]),
      .pev_alloc_discard  (s3_age),
      .pev_alloc_handler  (s3_handler),
      .pev_alloc_way      (si_rd_data[SI_FLOW+:2]),
      .pev_room           (pev_room),
      .mem_rd_valid       (mem_rd_valid),
      .mem_rd_ready       (mem_rd_ready),
      .mem_rd_addr        (mem_rd_addr),
      .mem_rd_len         (mem_rd_len),
      .mem_rd_tag         (mem_rd_tag),
      .mem_rdat_valid     (mem_rdat_valid),
      .mem_rdat_data      (mem_rdat_data),
      .mem_rdat_tag       (mem_rdat_tag),
      .mem_rdat_last      (mem_rdat_last),
      .mem_rdat_err       (mem_rdat_err),
      .mem_rdat_free      (mem_rdat_free),
      .mem_wr_valid       (mem_wr_valid),
      .mem_wr_ready       (mem_wr_ready),
      .mem_wr_addr        (mem_wr_addr),
      .mem_wr_len         (mem_wr_len),
      .mem_wr_tag         (mem_wr_tag),
      .mem_wdat_valid     (mem_wdat_valid),
      .mem_wdat_ready     (mem_wdat_ready),
      .mem_wdat_data      (mem_wdat_data),
      .mem_wdat_last      (mem_wdat_last),
      .mem_b_valid        (mem_b_valid),
      .mem_b_tag          (mem_b_tag),
      .mem_b_err          (mem_b_err),
      .ev_valid           (ev_valid),
      .ev_ready           (ev_ready),
      .ev_flow            (ev_flow),
      .ev_ctx             (ev_ctx),
      .ev_static_dirty    (ev_static_dirty),
      .stg_valid          (stg_valid),
      .stg_handler        (stg_handler),
      .stg_line           (stg_line),
      .stg_data           (stg_data),
      .stage_done_valid   (stage_done_valid),
      .stage_done_handler (stage_done_handler),
      .dir_base           (table_dir_base),
      .ctx_base           (table_ctx_base),
      .set_base           (table_set_base),
      .stash_base         (table_stash_base),
      .buckets_log2       (table_log2),
      .flow_start         (table_start),
      .tick               (tick),
      .sweep_done         (sweep_done),
      .event_new          (event_new),
      .event_full         (event_full),
      .event_dram_err     (event_dram_err),
      .event_stash        (event_stash)
  );

  mw_flw_park #(
      .HANDLERS    (HANDLERS),
      .PARK_ENTRIES(PARK_ENTRIES)
  ) u_park (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done     (park_init_done),
      .free_valid    (park_free_valid),
      .free_entry    (park_free_entry),
      .free_pop      (free_pop),
      .free_count    (park_free_count),
      .append_valid  (append_valid),
      .append_handler(s3_wait ? WAIT_LIST : {{(L_W - H_W) {1'b0}}, s3_handler}),
      .append_entry  (s3_entry),
      .append_slot   (s3_slot),
      .append_data   (s3_data),
      .end_valid     (end_valid),
      .end_entry     (cur_entry),
      .end_data      (s3_data[63:0]),
      .handler_replay(handler_replay),
      .wait_ready    (wait_ready),
      .list_empty    (list_empty),
      .retry_done    (retry_done),
      .retry_stay    (s2_retry_stay),
      .retry_keep    (s2_park),
      .replay_valid  (replay_valid),
      .replay_ready  (replay_ready),
      .replay_end    (replay_end),
      .replay_handler(replay_list),
      .replay_wait   (replay_wait),
      .replay_entry  (replay_entry),
      .replay_slot   (replay_slot),
      .replay_data   (replay_data)
  );

  // ---------------------------------------------------------------------------
  // Park credit back to mw_prs: a MAC START that leaves the lookup without parking, or a
  // parked MAC START that leaves for the stream. A START on the wait list keeps its credit.
  wire credit_return = s2_advance && !s2_data[ST_REINJ_LSB] &&
      ((s2_start && !s2_park && !s2_retry_stay) || (s2_op == OP_REPLAY_START));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_credit <= 1'b0;
    end else begin
      park_credit <= credit_return;
    end
  end

  // Events, in counter order from EVT_FLW_HIT
  reg [7:0] event_reg;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_reg <= 8'd0;
    end else begin
      event_reg[0] <= s2_advance && s2_dispatch_hit;
      event_reg[1] <= alloc_valid;
      event_reg[2] <= event_new;
      event_reg[3] <= event_full;
      event_reg[4] <= pev_alloc_valid;
      event_reg[5] <= free_pop;
      event_reg[6] <= event_dram_err;
      event_reg[7] <= event_stash;
    end
  end
  assign evt = event_reg;

  // mw_hcl sends slot, flow and tag as zero, so these inputs have no reader. Without DRAINS
  // the decision channel has none either. The park free count and the unknown-PASS flag are
  // read by the bound checker only, and the stage 3 advance by the top-level statistics.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = &{1'b0, park_free_count, inflight_pass_unknown, s3_advance, drain_room,
                         drain_stale, up_slot, up_flow, up_tag, ev_slot, drain_valid, drain_kind, drain_slot,
                         drain_flow};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
