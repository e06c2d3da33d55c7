// Lookup: set row read and key compare, then the decision, set row write and slot
// information read
//
// A START of a flow packet reads its cache set when it is taken and compares the key of
// all four ways one cycle later. The next stage decides between dispatch, park and miss,
// writes the set row back, reads the slot information of the chosen slot and, for a miss,
// allocates a handler and picks the victim.
module mw_flw_lookup (
    clk,
    rst_n,
    s1_room,
    clear_done,
    s2_valid,
    s2_advance,
    s2_op,
    s2_data,
    s2_slot,
    s2_handler,
    s2_status,
    s2_has_slot,
    s2_new,
    s2_start,
    s2_lookup,
    s2_lookup_slot,
    s2_park,
    s2_park_handler,
    s2_miss,
    s2_dispatch_hit,
    s2_wait_join,
    s2_retry_stay,
    s2_way_handlers,
    s2_reads_set,
    victim_evict,
    victim_key,
    si_rd_data,
    si_way_data,
    s2_flush_ways,
    flush_insert_take,
    cur_parked,
    cur_entry,
    cur_slot,
    cur_has_slot,
    alloc_valid,
    alloc_bucket_a,
    alloc_bucket_b,
    alloc_fingerprint,
    free_pop,
    accept,
    in_op,
    in_data,
    in_slot,
    in_handler,
    in_status,
    in_has_slot,
    in_new,
    in_flow_packet,
    in_set_read,
    in_set,
    s3_room,
    decision_held,
    handler_active,
    handler_gen,
    handler_free_any,
    handler_spare,
    handler_free_index,
    pev_room,
    park_free_valid,
    park_free_entry,
    s2_entry,
    s2_set,
    way_busy,
    handler_replay,
    handler_draining,
    drain_done,
    drain_stay,
    drain_alloc,
    drain_hold,
    drain_release,
    drain_stale,
    drain_handler,
    fill_pick,
    fill_take,
    fill_slot,
    fill_flow,
    fill_epoch,
    fill_tick,
    fill_new,
    fill_fresh,
    fill_closed,
    handler_slot,
    handler_filling,
    handler_attached,
    idle_timeout,
    close_timeout,
    age_result_valid,
    age_result_cached,
    age_result_evict,
    buckets_log2,
    tick
);
  parameter integer SLOTS = 8192;
  parameter integer HANDLERS = 64;
  parameter integer PARK_ENTRIES = 256;

  `include "mw_stream.vh"
  `include "mw_ctx.vh"

  localparam integer H = HANDLERS;
  localparam integer H_W = (HANDLERS > 1) ? $clog2(HANDLERS) : 1;
  localparam integer P_W = (PARK_ENTRIES > 1) ? $clog2(PARK_ENTRIES) : 1;
  localparam integer SETS = SLOTS / 4;
  localparam integer SET_W = $clog2(SETS);
  localparam integer GEN_W = 4;
  localparam integer IX_W = REC_FLOW_W;
  localparam integer BKT_W = IX_W - 2;
  localparam integer BKT_LIMIT = IX_W - 3;
  localparam [4:0] BKT_MAX = BKT_LIMIT[4:0];
  localparam integer HID_W = 6;
  localparam integer ROW_W = 4 * (1 + KEY_W + HID_W + GEN_W) + 6;

  // Each set row ends with the number of the set's frames on the wait list
  localparam integer WAIT_W = P_W + 1;
  localparam integer RAM_W = ROW_W + WAIT_W;
  localparam [WAIT_W-1:0] WAIT_ONE = 1;
  `include "mw_flw_defs.vh"
  localparam [SET_W:0] SETS_COUNT = SETS[SET_W:0];

  input wire clk;
  input wire rst_n;
  output wire s1_room;
  output reg clear_done;
  output reg s2_valid;
  output wire s2_advance;
  output reg [OP_W-1:0] s2_op;
  output reg [REC_DATA_W-1:0] s2_data;
  output reg [REC_SLOT_W-1:0] s2_slot;
  output reg [H_W-1:0] s2_handler;
  output reg [ST_FLW_STAT_W-1:0] s2_status;
  output reg s2_has_slot;
  output reg s2_new;
  output wire s2_start;
  output wire s2_lookup;
  output wire [REC_SLOT_W-1:0] s2_lookup_slot;
  output wire s2_park;
  output wire [H_W-1:0] s2_park_handler;
  output wire s2_miss;
  output wire s2_dispatch_hit;
  output wire s2_wait_join;
  output wire s2_retry_stay;
  output wire [4*H_W-1:0] s2_way_handlers;
  output wire s2_reads_set;
  output wire victim_evict;
  output wire [KEY_W-1:0] victim_key;
  output wire [SI_W-1:0] si_rd_data;
  output wire [4*SI_W-1:0] si_way_data;
  output wire [3:0] s2_flush_ways;
  output wire flush_insert_take;
  output reg cur_parked;
  output reg [P_W-1:0] cur_entry;
  output reg [REC_SLOT_W-1:0] cur_slot;
  output reg cur_has_slot;
  output wire alloc_valid;
  output wire [BKT_W-1:0] alloc_bucket_a;
  output wire [BKT_W-1:0] alloc_bucket_b;
  output wire [31:0] alloc_fingerprint;
  output wire free_pop;
  output wire [P_W-1:0] s2_entry;
  output reg [SET_W-1:0] s2_set;
  input wire [3:0] way_busy;
  input wire [H-1:0] handler_replay;
  input wire [H-1:0] handler_draining;
  output wire drain_done;
  output wire drain_stay;
  output wire drain_alloc;
  output wire drain_hold;
  output wire drain_release;
  output wire drain_stale;
  output wire [H_W-1:0] drain_handler;
  input wire accept;
  input wire [OP_W-1:0] in_op;
  input wire [REC_DATA_W-1:0] in_data;
  input wire [REC_SLOT_W-1:0] in_slot;
  input wire [H_W-1:0] in_handler;
  input wire [ST_FLW_STAT_W-1:0] in_status;
  input wire in_has_slot;
  input wire in_new;
  input wire in_flow_packet;
  input wire in_set_read;
  input wire [SET_W-1:0] in_set;
  input wire s3_room;
  input wire decision_held;
  input wire [H-1:0] handler_active;
  input wire [H*GEN_W-1:0] handler_gen;
  input wire handler_free_any;
  input wire handler_spare;
  input wire [H_W-1:0] handler_free_index;
  input wire pev_room;
  input wire park_free_valid;
  input wire [P_W-1:0] park_free_entry;
  input wire fill_pick;
  input wire fill_take;
  input wire [REC_SLOT_W-1:0] fill_slot;
  input wire [IX_W-1:0] fill_flow;
  input wire [EPOCH_W-1:0] fill_epoch;
  input wire [CX_TICK_W-1:0] fill_tick;
  input wire fill_new;
  input wire fill_fresh;
  input wire fill_closed;
  input wire [15:0] idle_timeout;
  input wire [15:0] close_timeout;
  output wire age_result_valid;
  output wire age_result_cached;
  output wire age_result_evict;
  input wire [H*REC_SLOT_W-1:0] handler_slot;
  input wire [H-1:0] handler_filling;
  input wire [H-1:0] handler_attached;
  input wire [4:0] buckets_log2;
  input wire [15:0] tick;

  reg [SET_W:0] clear_index;

  // ---------------------------------------------------------------------------
  // Stage 1: set row read, key compare
  reg s1_valid;
  reg [OP_W-1:0] s1_op;
  reg [REC_DATA_W-1:0] s1_data;
  reg [REC_SLOT_W-1:0] s1_slot;
  reg [H_W-1:0] s1_handler;
  reg [ST_FLW_STAT_W-1:0] s1_status;
  reg s1_has_slot;
  reg s1_new;
  reg s1_flow_packet;
  reg s1_set_read;
  reg [SET_W-1:0] s1_set;
  reg s1_forward;
  reg [RAM_W-1:0] s1_forward_row;

  wire set_wr_en;
  wire [SET_W-1:0] set_wr_addr;
  wire [RAM_W-1:0] set_wr_data;
  wire [RAM_W-1:0] set_rd_data;
  wire s1_advance;

  mw_ram_1r1w #(
      .WIDTH (RAM_W),
      .DEPTH (SETS),
      .ADDR_W(SET_W)
  ) u_set_ram (
      .clk    (clk),
      .rd_en  (accept && in_set_read),
      .rd_addr(in_set),
      .rd_data(set_rd_data),
      .wr_en  (set_wr_en),
      .wr_addr(set_wr_addr),
      .wr_data(set_wr_data)
  );

  assign s1_room = !s1_valid || s1_advance;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_op <= OP_START;
      s1_slot <= {REC_SLOT_W{1'b0}};
      s1_handler <= {H_W{1'b0}};
      s1_status <= FLW_HIT;
      s1_has_slot <= 1'b0;
      s1_new <= 1'b0;
      s1_flow_packet <= 1'b0;
      s1_set_read <= 1'b0;
      s1_set <= {SET_W{1'b0}};
      s1_forward <= 1'b0;
    end else begin
      if (accept) begin
        s1_valid <= 1'b1;
        s1_op <= in_op;
        s1_slot <= in_slot;
        s1_handler <= in_handler;
        s1_status <= in_status;
        s1_has_slot <= in_has_slot;
        s1_new <= in_new;
        s1_flow_packet <= in_flow_packet;
        s1_set_read <= in_set_read;
        s1_set <= in_set;
        s1_forward <= set_wr_en && (set_wr_addr == in_set);
      end else begin
        if (s1_advance) begin
          s1_valid <= 1'b0;
        end
        if (set_wr_en && (set_wr_addr == s1_set)) begin
          s1_forward <= 1'b1;
        end
      end
    end
  end

  // Data registers qualified by the valid bits
  always @(posedge clk) begin
    if (accept) begin
      s1_data <= in_data;
    end
    if (accept ? (set_wr_en && (set_wr_addr == in_set)) : (set_wr_en && (set_wr_addr == s1_set))) begin
      s1_forward_row <= set_wr_data;
    end
  end

  wire [RAM_W-1:0] s1_row = s1_forward ? s1_forward_row : set_rd_data;
  wire [KEY_W-1:0] s1_key = s1_data[ST_KEY_LSB+:KEY_W];
  wire [3:0] s1_hit;

  // ---------------------------------------------------------------------------
  // Stage 2: decision, set row write, slot information read
  reg s2_flow_packet;
  reg s2_set_read;
  reg [RAM_W-1:0] s2_row;
  reg [3:0] s2_hit;

  // A row read must not pass a write of the same row issued in the same cycle. It waits a
  // cycle and takes the row from the forward register.
  assign s1_advance = s1_valid && (!s2_valid || s2_advance) && !(s1_set_read && s2_advance &&
                                                               s2_set_read && (s1_set == s2_set));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
      s2_op <= OP_START;
      s2_slot <= {REC_SLOT_W{1'b0}};
      s2_handler <= {H_W{1'b0}};
      s2_status <= FLW_HIT;
      s2_has_slot <= 1'b0;
      s2_new <= 1'b0;
      s2_flow_packet <= 1'b0;
      s2_set_read <= 1'b0;
      s2_set <= {SET_W{1'b0}};
      s2_hit <= 4'd0;
    end else begin
      if (s1_advance) begin
        s2_valid <= 1'b1;
        s2_op <= s1_op;
        s2_slot <= s1_slot;
        s2_handler <= s1_handler;
        s2_status <= s1_status;
        s2_has_slot <= s1_has_slot;
        s2_new <= s1_new;
        s2_flow_packet <= s1_flow_packet;
        s2_set_read <= s1_set_read;
        s2_set <= s1_set;
        s2_hit <= s1_hit;
      end else if (s2_advance) begin
        s2_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (s1_advance) begin
      s2_data <= s1_data;
      s2_row  <= s1_row;
    end
  end

  // Way state of the set: hits, handlers on ways, victim and the updated row
  wire s2_age = (s2_op == OP_AGE);
  wire age_evict;
  wire [1:0] age_way;
  wire [KEY_W-1:0] ways_victim_key;
  wire s2_flush_find = (s2_op == OP_FLUSH_FIND);
  wire s2_flush_insert = (s2_op == OP_FLUSH_INSERT);
  wire [3:0] way_pending;
  wire [3:0] way_occupied;
  wire [4*H_W-1:0] way_handlers;
  wire s2_is_hit;
  wire [1:0] s2_hit_way;
  wire victim_found;
  wire [1:0] victim_way;
  wire [ROW_W-1:0] s2_new_row;

  // Zero extension of the set to a slot number, upper bits unused
  /* verilator lint_off UNUSEDSIGNAL */
  wire [REC_SLOT_W+SET_W+1:0] s2_set_slot_wide = {{REC_SLOT_W{1'b0}}, s2_set, 2'b00};
  /* verilator lint_on UNUSEDSIGNAL */

  // The row update is chosen by the operation alone. A decision that turns it down either
  // writes no row (set_wr_en) or keeps the ways as read (s2_wait_join), so the late
  // decision only selects at the RAM input.
  wire row_insert = (s2_lookup && !s2_is_hit) || s2_flush_insert;
  wire row_invalidate = (s2_op == OP_INVALIDATE) || s2_age;
  wire row_attach = (s2_op == OP_DRAIN);

  mw_flw_ways #(
      .HANDLERS(HANDLERS),
      .HID_W   (HID_W),
      .GEN_W   (GEN_W)
  ) u_ways (
      .compare_row     (s1_row[ROW_W-1:0]),
      .compare_key     (s1_key),
      .compare_hit     (s1_hit),
      .row             (s2_row[ROW_W-1:0]),
      .hit             (s2_hit),
      .handler_active  (handler_active),
      .handler_gen     (handler_gen),
      .handler_attached(handler_attached),
      .handler_slot    (handler_slot),
      .row_slot        (s2_set_slot_wide[REC_SLOT_W-1:0]),
      .way_busy        (way_busy),
      .alloc_handler   (s2_flush_insert ? s2_handler : handler_free_index),
      .key             (s2_data[ST_KEY_LSB+:KEY_W]),
      .insert          (row_insert),
      .invalidate      (row_invalidate),
      .invalid_way     (s2_age ? age_way : s2_slot[1:0]),
      .attach          (row_attach),
      .way_occupied    (way_occupied),
      .way_pending     (way_pending),
      .way_handlers    (way_handlers),
      .is_hit          (s2_is_hit),
      .hit_way         (s2_hit_way),
      .victim_found    (victim_found),
      .victim_way      (victim_way),
      .victim_evict    (victim_evict),
      .victim_key      (ways_victim_key),
      .new_row         (s2_new_row)
  );

  wire [H_W-1:0] hit_handler = way_handlers[s2_hit_way*H_W+:H_W];
  assign s2_way_handlers = way_handlers;
  assign s2_reads_set = s2_valid && s2_set_read;

  // FLUSH operations. A find compares the flow index with every way that holds its flow,
  // which excludes a way whose handler has not sent its FILL yet, because its slot
  // information still names the victim. A way whose handler generation has wrapped names a
  // handler that fills another slot or none, and it holds its flow.
  // An insert takes a victim for the flush handler as a miss would. One that hits, or finds
  // no victim, gives the bucket back, because the handlers on the set may wait for it.
  reg [3:0] way_filling;
  reg [H_W-1:0] way_owner;
  reg [REC_SLOT_W-1:0] way_slot;
  integer i4;
  always @* begin
    for (i4 = 0; i4 < 4; i4 = i4 + 1) begin
      way_owner = way_handlers[i4*H_W+:H_W];
      way_slot = s2_set_slot_wide[REC_SLOT_W-1:0];
      way_slot[1:0] = i4[1:0];
      way_filling[i4] = way_pending[i4] && handler_filling[way_owner] &&
          (handler_slot[way_owner*REC_SLOT_W+:REC_SLOT_W] == way_slot);
    end
  end
  assign s2_flush_ways = way_occupied & ~way_filling;

  // AGE operations. The stage holds an AGE for one cycle to read the slot information of the
  // four ways, once stage 3 no longer needs the RAM output. The way that holds the visited
  // flow leaves by an EVICT when it is idle by its tick, has no handler and no START in
  // flight, and a pending-eviction entry is free.
  localparam integer WAY_BITS = 1 + KEY_W + HID_W + GEN_W;
  reg s2_age_loaded;
  wire age_read = s2_valid && s2_age && !s2_age_loaded && s3_room;
  reg [3:0] age_match;
  integer i5;
  always @* begin
    for (i5 = 0; i5 < 4; i5 = i5 + 1) begin
      age_match[i5] = s2_flush_ways[i5] &&
          (si_way_data[i5*SI_W+SI_FLOW+:IX_W] == s2_data[IX_W-1:0]);
    end
  end
  wire age_cached;

  mw_ffs #(
      .N    (4),
      .IDX_W(2)
  ) u_age_ffs (
      .vec  (age_match),
      .found(age_cached),
      .index(age_way)
  );

  // Idle test of every way, so that the matching way only picks a result
  reg [3:0] way_idle;
  reg [15:0] way_ticks;
  integer i6;
  always @* begin
    for (i6 = 0; i6 < 4; i6 = i6 + 1) begin
      way_ticks = tick - si_way_data[i6*SI_W+SI_TICK+:CX_TICK_W];
      way_idle[i6] = way_ticks >= (si_way_data[i6*SI_W+SI_CLOSED] ? close_timeout : idle_timeout);
    end
  end
  wire age_idle = way_idle[age_way];
  // A probe only asks whether a stash flow is cached, before it moves back
  assign age_evict = s2_age && s2_age_loaded && !s2_data[IX_W] && age_cached && !way_pending[age_way] &&
      !way_busy[age_way] && pev_room && age_idle;
  assign age_result_valid = s2_advance && s2_age;
  assign age_result_cached = age_cached;
  assign age_result_evict = age_evict;
  assign victim_key = s2_age ? s2_row[age_way*WAY_BITS+1+:KEY_W] : ways_victim_key;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_age_loaded <= 1'b0;
    end else if (s2_advance) begin
      s2_age_loaded <= 1'b0;
    end else if (age_read) begin
      s2_age_loaded <= 1'b1;
    end
  end
  assign flush_insert_take = s2_flush_insert && !s2_is_hit && victim_found &&
      (!victim_evict || pev_room);

  // Decision. A new START joins the wait list when its set has frames there, or when it
  // misses without a handler, a victim or a pending-eviction entry. A retried wait list head
  // stays at the head in the second case.
  wire [WAIT_W-1:0] s2_waiting = s2_row[RAM_W-1-:WAIT_W];
  wire s2_new_start = (s2_op == OP_START);
  wire s2_retry = (s2_op == OP_RETRY_START);
  // A miss leaves the handlers held back for drain marks
  wire miss_ready = handler_spare && victim_found && (!victim_evict || pev_room);
  wire s2_miss_short = s2_lookup && !s2_is_hit && !miss_ready;
  assign s2_start  = s2_new_start || s2_retry;
  assign s2_lookup = s2_start && s2_flow_packet;
  wire s2_reinj = s2_data[ST_REINJ_LSB];
  assign s2_wait_join = s2_new_start && s2_flow_packet &&
      (((s2_waiting != {WAIT_W{1'b0}}) && !s2_reinj) || s2_miss_short);
  assign s2_retry_stay = s2_retry && s2_miss_short;
  wire s2_decided = s2_lookup && !s2_wait_join && !s2_retry_stay;
  // Re-injected frames of a draining flow pass its drain handler
  wire s2_park_hit = s2_decided && s2_is_hit && way_pending[s2_hit_way] && !s2_reinj;
  assign s2_dispatch_hit = s2_decided && s2_is_hit && (!way_pending[s2_hit_way] || s2_reinj);
  assign s2_miss = s2_decided && !s2_is_hit;
  assign s2_park = s2_park_hit || s2_miss || s2_wait_join;

  // A new START that parks takes a free entry. The park credit of mw_prs guarantees one for
  // every MAC START, so the stage waits for an entry without looking at the decision, which
  // keeps the decision off the stall path (the checker asserts that it never waits).
  wire s2_end_write_wait;
  wire s2_no_entry = s2_new_start && s2_flow_packet && !s2_reinj && !park_free_valid;

  // The handler table applies the previous decision one cycle late. Only an END, which reads
  // no handler state, passes stage 2 while a result that decisions read is held.
  wire s2_any_end = (s2_op == OP_END) || (s2_op == OP_REPLAY_END) || (s2_op == OP_RETRY_END);
  wire s2_table_wait = decision_held && !s2_any_end;
  wire s2_stall = s2_end_write_wait || s2_no_entry || s2_table_wait || (s2_age && !s2_age_loaded);
  assign s2_advance = s2_valid && !s2_stall && s3_room;

  // A retried head carries its park entry in the slot field
  wire [P_W-1:0] s2_retry_entry = s2_slot[P_W-1:0];
  wire [WAIT_W-1:0] s2_waiting_next = s2_waiting + (s2_wait_join ? WAIT_ONE : {WAIT_W{1'b0}}) -
      ((s2_retry && !s2_retry_stay) ? WAIT_ONE : {WAIT_W{1'b0}});

  wire [1:0] s2_way = s2_age ? age_way : s2_is_hit ? s2_hit_way : victim_way;
  // Zero extension of the set and way to a slot number, upper bits unused
  /* verilator lint_off UNUSEDSIGNAL */
  wire [REC_SLOT_W+SET_W+1:0] s2_slot_wide = {{REC_SLOT_W{1'b0}}, s2_set, s2_way};
  /* verilator lint_on UNUSEDSIGNAL */
  assign s2_lookup_slot  = s2_slot_wide[REC_SLOT_W-1:0];
  assign s2_park_handler = s2_miss ? handler_free_index : hit_handler;

  // Packet being handled: the END follows its START through the pipeline
  reg [EPOCH_W-1:0] cur_epoch;
  reg cur_closed;
  wire s2_fin_rst = (s2_data[ST_PROTO_LSB+:8] == 8'd6) &&
      (s2_data[ST_TCP_FLAGS_LSB] || s2_data[ST_TCP_FLAGS_LSB+2]);

  wire s2_end = (s2_op == OP_END) || (s2_op == OP_REPLAY_END) || (s2_op == OP_RETRY_END);
  wire s2_end_good = (s2_data[EN_STATUS_LSB+:EN_STATUS_W] == FSTAT_GOOD);
  wire s2_end_commit = s2_valid && s2_end && !cur_parked && cur_has_slot && s2_end_good;
  // The first packet after a FLUSH brought its flow in clears the fresh mark, good or not
  wire s2_end_fresh = s2_valid && s2_end && !cur_parked && cur_has_slot && si_rd_data[SI_FRESH];
  assign s2_end_write_wait = (s2_end_commit || s2_end_fresh) && fill_pick;

  // Drain marks and ends. A mark attaches a new drain handler to the flow's way, or stops the
  // replay of the handler already on it. An end lets the drain handler replay its list. A
  // message for a way that no longer holds a draining or dispatching flow is dropped.
  wire s2_drain = (s2_op == OP_DRAIN);
  wire s2_drain_mark = s2_drain && s2_new;
  wire [1:0] drain_way = s2_slot[1:0];
  wire drain_pending = way_pending[drain_way];
  assign drain_handler = drain_pending ? way_handlers[drain_way*H_W+:H_W] : handler_free_index;
  wire drain_free_way = way_occupied[drain_way] && !drain_pending;
  assign drain_hold = s2_drain_mark && drain_pending &&
      (handler_replay[drain_handler] || handler_draining[drain_handler]);
  assign drain_release = s2_drain && !s2_new && drain_pending && handler_draining[drain_handler];
  assign drain_stay = s2_drain_mark && drain_free_way && !handler_free_any;
  assign drain_alloc = s2_drain_mark && drain_free_way && handler_free_any;
  assign drain_stale = s2_drain && !drain_hold && !drain_release && !drain_stay && !drain_alloc;
  assign drain_done = s2_advance && s2_drain && !drain_stay;

  // A frame that joins the wait list leaves the ways as they are
  wire [ROW_W-1:0] s2_row_ways = s2_wait_join ? s2_row[ROW_W-1:0] : s2_new_row;
  assign set_wr_en = clear_done ? (s2_advance && s2_set_read && !s2_retry_stay &&
                                   (!s2_drain || drain_alloc) && !s2_flush_find &&
                                   (!s2_flush_insert || flush_insert_take) &&
                                   (!s2_age || age_evict)) : !clear_index[SET_W];
  assign set_wr_addr = clear_done ? s2_set : clear_index[SET_W-1:0];
  assign set_wr_data = clear_done ? {s2_waiting_next, s2_row_ways} : {RAM_W{1'b0}};

  // Clear every row after reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_done  <= 1'b0;
      clear_index <= {(SET_W + 1) {1'b0}};
    end else if (!clear_done) begin
      clear_index <= clear_index + {{SET_W{1'b0}}, 1'b1};
      if (clear_index == SETS_COUNT - {{SET_W{1'b0}}, 1'b1}) begin
        clear_done <= 1'b1;
      end
    end
  end

  // Slot information RAM: written by committed ENDs and by FILLs, read for packets and victims
  wire si_rd_en = (s2_advance && (s2_decided || (s2_op == OP_REPLAY_START) || s2_flush_find ||
                                  flush_insert_take)) || age_read;
  // Slot numbers are wider than the RAM address when the cache is built smaller
  /* verilator lint_off UNUSEDSIGNAL */
  wire [REC_SLOT_W-1:0] si_rd_addr = (s2_op == OP_REPLAY_START) ? s2_slot : s2_lookup_slot;
  reg [REC_SLOT_W-1:0] si_wr_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  reg si_wr_en;
  reg [SI_W-1:0] si_wr_data;

  always @* begin
    si_wr_en   = 1'b0;
    si_wr_addr = cur_slot;
    si_wr_data = si_rd_data;
    if (s2_advance && s2_end_commit) begin
      si_wr_en = 1'b1;
      si_wr_data[SI_EPOCH+:EPOCH_W] = cur_epoch;
      si_wr_data[SI_TICK+:CX_TICK_W] = tick;
      si_wr_data[SI_FRESH] = 1'b0;
      si_wr_data[SI_CLOSED] = si_rd_data[SI_CLOSED] || cur_closed;
      if (si_rd_data[SI_EPOCH+:EPOCH_W] != cur_epoch) begin
        si_wr_data[SI_DIRTY] = 1'b1;
      end
    end else if (s2_advance && s2_end_fresh) begin
      si_wr_en = 1'b1;
      si_wr_data[SI_FRESH] = 1'b0;
    end else if (fill_take) begin
      si_wr_en   = 1'b1;
      si_wr_addr = fill_slot;
      si_wr_data = {fill_closed, fill_fresh, fill_new, fill_tick, fill_epoch, fill_flow};
    end
  end

  // One RAM per way, so that a FLUSH find reads the flow index of all four ways of its set
  reg [1:0] si_rd_way;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      si_rd_way <= 2'd0;
    end else if (si_rd_en) begin
      si_rd_way <= si_rd_addr[1:0];
    end else if (age_evict && s2_advance) begin
      si_rd_way <= age_way;
    end
  end

  genvar g;
  generate
    for (g = 0; g < 4; g = g + 1) begin : g_slot_ram
      localparam [1:0] WAY = g;
      mw_ram_1r1w #(
          .WIDTH (SI_W),
          .DEPTH (SETS),
          .ADDR_W(SET_W)
      ) u_slot_ram (
          .clk    (clk),
          .rd_en  (si_rd_en),
          .rd_addr(si_rd_addr[2+:SET_W]),
          .rd_data(si_way_data[g*SI_W+:SI_W]),
          .wr_en  (si_wr_en && (si_wr_addr[1:0] == WAY)),
          .wr_addr(si_wr_addr[2+:SET_W]),
          .wr_data(si_wr_data)
      );
    end
  endgenerate

  assign si_rd_data = si_way_data[si_rd_way*SI_W+:SI_W];

  // Handler allocation
  wire [4:0] bucket_bits = (buckets_log2 > BKT_MAX) ? BKT_MAX : buckets_log2;
  wire [BKT_W-1:0] bucket_mask = ~({BKT_W{1'b1}} << bucket_bits);
  wire [31:0] s2_hash1 = s2_data[ST_HASH1_LSB+:HASH_W];
  wire [31:0] s2_hash2 = s2_data[ST_HASH2_LSB+:HASH_W];
  assign alloc_bucket_a = s2_hash1[BKT_W-1:0] & bucket_mask;
  assign alloc_bucket_b = s2_hash2[BKT_W-1:0] & bucket_mask;
  assign alloc_fingerprint = s2_hash1 ^ {s2_hash2[15:0], s2_hash2[31:16]};
  assign alloc_valid = s2_advance && s2_miss;

  // Park entry taken at the decision, written one stage later
  assign free_pop = s2_advance && s2_new_start && s2_park;
  assign s2_entry = s2_retry ? s2_retry_entry : park_free_entry;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_parked <= 1'b0;
      cur_entry <= {P_W{1'b0}};
      cur_slot <= {REC_SLOT_W{1'b0}};
      cur_has_slot <= 1'b0;
      cur_epoch <= {EPOCH_W{1'b0}};
      cur_closed <= 1'b0;
    end else begin
      if (s2_advance && (s2_start || (s2_op == OP_REPLAY_START))) begin
        cur_closed <= s2_fin_rst;
      end
      if (s2_advance && s2_start) begin
        cur_parked <= s2_park;
        cur_entry <= s2_entry;
        cur_slot <= s2_lookup_slot;
        cur_has_slot <= s2_lookup;
        cur_epoch <= s2_data[ST_EPOCH_LSB+:EPOCH_W];
      end
      if (s2_advance && (s2_op == OP_REPLAY_START)) begin
        cur_parked <= 1'b0;
        cur_slot <= s2_slot;
        cur_has_slot <= s2_has_slot;
        cur_epoch <= s2_data[ST_EPOCH_LSB+:EPOCH_W];
      end
    end
  end

endmodule
