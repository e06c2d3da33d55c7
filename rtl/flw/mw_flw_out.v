// Stage 3 of the flow lookup and the record output
//
// The lookup result leaves here as START or END, as the victim's EVICT, or as the FLUSH record
// of a flow found in the cache. A parked START is written to the park buffer instead. Records
// queue in a two-entry FIFO, and FILL tokens pass ahead of it only between packets. STARTs
// that leave with a slot are counted in flight, and their ways are kept from being victims.
module mw_flw_out (
    clk,
    rst_n,
    s2_advance,
    s2_op,
    s2_data,
    s2_slot,
    s2_handler,
    s2_status,
    s2_has_slot,
    s2_new,
    s2_park,
    s2_park_handler,
    s2_miss,
    s2_wait_join,
    s2_retry_stay,
    s2_entry,
    s2_set,
    s2_lookup,
    s2_lookup_slot,
    s2_flush_ways,
    flush_insert_take,
    victim_evict,
    victim_key,
    age_result_evict,
    si_rd_data,
    si_way_data,
    cur_parked,
    cur_slot,
    cur_has_slot,
    flush_request_flow,
    flush_request_kind,
    drain_valid,
    drain_kind,
    drain_slot,
    drain_marked,
    way_busy,
    inflight_pass_unknown,
    s3_room,
    s3_valid,
    s3_advance,
    s3_start,
    s3_park,
    s3_wait,
    s3_handler,
    s3_entry,
    s3_slot,
    s3_data,
    s3_age,
    append_valid,
    end_valid,
    pev_alloc_valid,
    flush_find_valid,
    flush_find_found,
    flush_insert_valid,
    fill_valid,
    fill_ready,
    fill_pick,
    fill_take,
    fill_slot,
    fill_flow,
    fill_handler,
    fill_data,
    fill_flush,
    fill_none,
    flush_record_sent,
    slot_ready_valid,
    head_handler,
    dn_valid,
    dn_ready,
    dn_type,
    dn_slot,
    dn_flow,
    dn_tag,
    dn_data
);
  parameter integer SLOTS = 8192;
  parameter integer HANDLERS = 64;
  parameter integer PARK_ENTRIES = 256;
  parameter integer DRAINS = 1;
  parameter integer INFLIGHT_ENTRIES = 32;

  `include "mw_stream.vh"
  `include "mw_ctx.vh"

  localparam integer H_W = (HANDLERS > 1) ? $clog2(HANDLERS) : 1;
  localparam integer P_W = (PARK_ENTRIES > 1) ? $clog2(PARK_ENTRIES) : 1;
  localparam integer SET_W = $clog2(SLOTS / 4);
  localparam integer SLOT_BITS = $clog2(SLOTS);
  localparam integer IX_W = REC_FLOW_W;
  localparam integer OUT_W = REC_TYPE_W + REC_SLOT_W + IX_W + REC_DATA_W + 1 + H_W;

  `include "mw_flw_defs.vh"

  input wire clk;
  input wire rst_n;

  // Stage 2 result
  input wire s2_advance;
  input wire [OP_W-1:0] s2_op;
  input wire [REC_DATA_W-1:0] s2_data;
  input wire [REC_SLOT_W-1:0] s2_slot;
  input wire [H_W-1:0] s2_handler;
  input wire [ST_FLW_STAT_W-1:0] s2_status;
  input wire s2_has_slot;
  input wire s2_new;
  input wire s2_park;
  input wire [H_W-1:0] s2_park_handler;
  input wire s2_miss;
  input wire s2_wait_join;
  input wire s2_retry_stay;
  input wire [P_W-1:0] s2_entry;
  input wire [SET_W-1:0] s2_set;
  input wire s2_lookup;
  input wire [REC_SLOT_W-1:0] s2_lookup_slot;
  input wire [3:0] s2_flush_ways;
  input wire flush_insert_take;
  input wire victim_evict;
  input wire [KEY_W-1:0] victim_key;
  input wire age_result_evict;
  input wire [SI_W-1:0] si_rd_data;
  input wire [4*SI_W-1:0] si_way_data;
  input wire cur_parked;
  input wire [REC_SLOT_W-1:0] cur_slot;
  input wire cur_has_slot;
  input wire [IX_W-1:0] flush_request_flow;
  input wire [FL_KIND_W-1:0] flush_request_kind;

  // Decisions of mw_tro, and the ways kept from being victims
  input wire drain_valid;
  input wire [DRAIN_KIND_W-1:0] drain_kind;
  input wire [REC_SLOT_W-1:0] drain_slot;
  input wire [3:0] drain_marked;
  output wire [3:0] way_busy;
  output wire inflight_pass_unknown;

  // Stage 3 towards the park buffer and the handlers
  output wire s3_room;
  output reg s3_valid;
  output wire s3_advance;
  output wire s3_start;
  output reg s3_park;
  output reg s3_wait;
  output reg [H_W-1:0] s3_handler;
  output reg [P_W-1:0] s3_entry;
  output reg [REC_SLOT_W-1:0] s3_slot;
  output reg [REC_DATA_W-1:0] s3_data;
  output wire s3_age;
  output wire append_valid;
  output wire end_valid;
  output wire pev_alloc_valid;
  output wire flush_find_valid;
  output wire flush_find_found;
  output wire flush_insert_valid;

  // FILL tokens
  input wire fill_valid;
  output wire fill_ready;
  output wire fill_pick;
  output wire fill_take;
  input wire [REC_SLOT_W-1:0] fill_slot;
  input wire [IX_W-1:0] fill_flow;
  input wire [H_W-1:0] fill_handler;
  input wire [CTX_W-1:0] fill_data;
  input wire fill_flush;
  input wire fill_none;
  output wire flush_record_sent;
  output wire slot_ready_valid;
  output wire [H_W-1:0] head_handler;

  // Records to mw_tro
  output wire dn_valid;
  input wire dn_ready;
  output wire [REC_TYPE_W-1:0] dn_type;
  output wire [REC_SLOT_W-1:0] dn_slot;
  output wire [REC_FLOW_W-1:0] dn_flow;
  output wire [REC_TAG_W-1:0] dn_tag;
  output wire [REC_DATA_W-1:0] dn_data;

  // FLUSH records: the kind, and lookup status NONE for a flow outside the table
  reg [REC_DATA_W-1:0] flush_found_data;
  reg [REC_DATA_W-1:0] flush_fill_data;
  always @* begin
    flush_found_data = {REC_DATA_W{1'b0}};
    flush_found_data[FL_KIND_LSB+:FL_KIND_W] = flush_request_kind;
    flush_found_data[ST_FLW_STAT_LSB+:ST_FLW_STAT_W] = FLW_HIT;
    flush_fill_data = flush_found_data;
    if (fill_none) begin
      flush_fill_data[ST_FLW_STAT_LSB+:ST_FLW_STAT_W] = FLW_NONE;
    end
  end

  // Stage 3 registers
  reg [OP_W-1:0] s3_op;
  reg [ST_FLW_STAT_W-1:0] s3_status;
  reg s3_has_slot;
  reg s3_new;
  reg s3_evict;
  reg [IX_W-1:0] cur_flow;
  reg [KEY_W-1:0] s3_victim_key;
  reg [3:0] s3_flush_ways;
  wire out_room;

  wire s3_end = (s3_op == OP_END) || (s3_op == OP_REPLAY_END) || (s3_op == OP_RETRY_END);
  assign s3_start = (s3_op == OP_START) || (s3_op == OP_REPLAY_START) || (s3_op == OP_RETRY_START);
  wire s3_end_parked = s3_end && cur_parked;

  // A FLUSH find matches the requested flow index against the ways that hold their flow,
  // and a FLUSH insert that reaches this stage always sends its victim's EVICT
  wire s3_flush_find = (s3_op == OP_FLUSH_FIND);
  wire s3_flush_insert = (s3_op == OP_FLUSH_INSERT);
  assign s3_age = (s3_op == OP_AGE);
  wire s3_victim = (s3_start && s3_park) || s3_flush_insert || s3_age;
  reg [3:0] flush_match;
  integer i8;
  always @* begin
    for (i8 = 0; i8 < 4; i8 = i8 + 1) begin
      flush_match[i8] = s3_flush_ways[i8] &&
          (si_way_data[i8*SI_W+SI_FLOW+:IX_W] == flush_request_flow);
    end
  end
  wire flush_found;
  wire [1:0] flush_way;

  mw_ffs #(
      .N    (4),
      .IDX_W(2)
  ) u_flush_ffs (
      .vec  (flush_match),
      .found(flush_found),
      .index(flush_way)
  );

  wire s3_out = s3_valid && ((s3_start && (!s3_park || s3_evict)) || (s3_end && !cur_parked) ||
                             (s3_flush_find && flush_found) || s3_flush_insert || s3_age);
  wire s3_slot_flow = s3_has_slot && (s3_status != FLW_NONE);

  // A START that leaves with a slot is counted in flight, and waits for a table entry
  wire s3_counted = (s3_start && !s3_park && s3_slot_flow) || (s3_flush_find && flush_found);
  wire inflight_ready;

  // A FLUSH find waits for output room and an in-flight entry whether or not it matches, to
  // keep the slot information compare off the stall path of stage 2
  wire s3_needs_out = (s3_start && (!s3_park || s3_evict)) || (s3_end && !cur_parked) ||
      s3_flush_find || s3_flush_insert || s3_age;
  wire s3_needs_count = (s3_start && !s3_park && s3_slot_flow) || s3_flush_find;
  assign s3_advance = s3_valid && (!s3_needs_out || out_room) &&
      !(s3_needs_count && !inflight_ready);
  assign s3_room = !s3_valid || s3_advance;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
      s3_op <= OP_START;
      s3_slot <= {REC_SLOT_W{1'b0}};
      s3_handler <= {H_W{1'b0}};
      s3_status <= FLW_HIT;
      s3_has_slot <= 1'b0;
      s3_new <= 1'b0;
      s3_park <= 1'b0;
      s3_entry <= {P_W{1'b0}};
      s3_wait <= 1'b0;
      s3_evict <= 1'b0;
      s3_flush_ways <= 4'd0;
    end else begin
      if (s2_advance) begin
        s3_valid <= (s2_op != OP_INVALIDATE) && (s2_op != OP_DRAIN) && !s2_retry_stay &&
            ((s2_op != OP_FLUSH_INSERT) || (flush_insert_take && victim_evict)) &&
            ((s2_op != OP_AGE) || age_result_evict);
        s3_wait <= s2_wait_join;
        s3_op <= s2_op;
        s3_park <= s2_park;
        s3_entry <= s2_entry;
        s3_handler <= s2_park ? s2_park_handler : s2_handler;
        s3_evict <= ((s2_miss || flush_insert_take) && victim_evict) || age_result_evict;
        s3_flush_ways <= s2_flush_ways;
        if (s2_op == OP_REPLAY_START) begin
          s3_slot <= s2_slot;
          s3_status <= s2_status;
          s3_has_slot <= s2_has_slot;
          s3_new <= s2_new;
        end else begin
          s3_slot <= s2_lookup_slot;
          s3_status <= s2_lookup ? FLW_HIT : FLW_NONE;
          s3_has_slot <= s2_lookup;
          s3_new <= 1'b0;
        end
      end else if (s3_advance) begin
        s3_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (s2_advance) begin
      s3_data <= s2_data;
      s3_victim_key <= victim_key;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_flow <= {IX_W{1'b0}};
    end else if (s3_advance && s3_start && !s3_park) begin
      cur_flow <= s3_has_slot ? si_rd_data[SI_FLOW+:IX_W] : {IX_W{1'b0}};
    end
  end

  // Output record
  wire [EPOCH_W-1:0] s3_packet_epoch = s3_data[ST_EPOCH_LSB+:EPOCH_W];
  wire s3_epoch_change = s3_has_slot && (si_rd_data[SI_EPOCH+:EPOCH_W] != s3_packet_epoch);
  wire s3_fresh = (s3_op != OP_REPLAY_START) && s3_has_slot && (s3_status == FLW_HIT) &&
      si_rd_data[SI_FRESH];
  reg [REC_DATA_W-1:0] s3_start_data;
  reg [REC_DATA_W-1:0] s3_evict_data;

  always @* begin
    s3_start_data = s3_data;
    s3_start_data[ST_FLW_STAT_LSB+:ST_FLW_STAT_W] = s3_fresh ? FLW_FILLED : s3_status;
    s3_start_data[ST_NEWFLOW_LSB] = s3_new;
    s3_start_data[ST_EPOCH_CHG_LSB] = s3_epoch_change;
    s3_evict_data = {REC_DATA_W{1'b0}};
    s3_evict_data[CX_KEY_LSB+:KEY_W] = s3_victim_key;
    s3_evict_data[CX_VALID_LSB] = 1'b1;
    s3_evict_data[CX_EPOCH_LSB+:EPOCH_W] = si_rd_data[SI_EPOCH+:EPOCH_W];
    s3_evict_data[CX_TICK_LSB+:CX_TICK_W] = si_rd_data[SI_TICK+:CX_TICK_W];
  end

  reg [REC_TYPE_W-1:0] out_type;
  reg [REC_SLOT_W-1:0] out_slot;
  reg [IX_W-1:0] out_flow;
  reg [REC_DATA_W-1:0] out_data;
  always @* begin
    if (s3_end) begin
      out_type = REC_END;
      out_slot = cur_has_slot ? cur_slot : {REC_SLOT_W{1'b0}};
      out_flow = cur_flow;
      out_data = s3_data;
    end else if (s3_flush_find) begin
      out_type = REC_FLUSH;
      out_slot = {s3_slot[REC_SLOT_W-1:2], flush_way};
      out_flow = flush_request_flow;
      out_data = flush_found_data;
    end else if (s3_victim) begin
      out_type = REC_EVICT;
      out_slot = s3_slot;
      out_flow = si_rd_data[SI_FLOW+:IX_W];
      out_data = s3_evict_data;
    end else begin
      out_type = REC_START;
      out_slot = s3_slot_flow ? s3_slot : {REC_SLOT_W{1'b0}};
      out_flow = s3_slot_flow ? si_rd_data[SI_FLOW+:IX_W] : {IX_W{1'b0}};
      out_data = s3_start_data;
    end
  end

  wire out_push = s3_advance && s3_out;
  wire out_valid;
  wire [OUT_W-1:0] out_head;
  wire out_pop;
  // Occupancy is not needed, the FIFO's ready says enough
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] out_count;
  /* verilator lint_on UNUSEDSIGNAL */
  // An aged slot has no handler waiting for its EVICT
  wire out_is_evict = s3_victim && !s3_age;

  mw_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(2),
      .CNT_W(2)
  ) u_out (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(out_push),
      .wr_ready(out_room),
      .wr_data ({out_is_evict, s3_handler, out_type, out_slot, out_flow, out_data}),
      .rd_valid(out_valid),
      .rd_ready(out_pop),
      .rd_data (out_head),
      .count   (out_count)
  );

  wire head_evict = out_head[OUT_W-1];
  assign head_handler = out_head[OUT_W-2-:H_W];
  wire [REC_TYPE_W-1:0] head_type = out_head[REC_SLOT_W+IX_W+REC_DATA_W+:REC_TYPE_W];
  wire [REC_SLOT_W-1:0] head_slot = out_head[IX_W+REC_DATA_W+:REC_SLOT_W];
  wire [IX_W-1:0] head_flow = out_head[REC_DATA_W+:IX_W];
  wire [REC_DATA_W-1:0] head_data = out_head[REC_DATA_W-1:0];

  // ---------------------------------------------------------------------------
  // STARTs and FLUSH records in flight to mw_tro's decision, and the ways they keep from
  // being victims. The FLUSH record after a flush handler's FILL is counted before it is
  // offered, so that an offered record is never taken back.
  reg flush_counted;
  wire flush_inc_ready;
  wire flush_inc_valid = fill_valid && fill_flush && !fill_none && !flush_counted;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_counted <= 1'b0;
    end else if (flush_inc_valid && flush_inc_ready) begin
      flush_counted <= 1'b1;
    end else if (fill_pick && dn_ready && fill_flush) begin
      flush_counted <= 1'b0;
    end
  end

  wire [3:0] inflight_busy;
  wire inflight_take = s3_advance && s3_counted;
  wire [SET_W-1:0] s3_set = s3_slot[2+:SET_W];
  wire [1:0] s3_way = s3_flush_find ? flush_way : s3_slot[1:0];
  wire [3:0] s3_way_bit = 4'b0001 << s3_way;
  wire [3:0] s3_busy = (s3_valid && s3_counted && (s3_set == s2_set)) ? s3_way_bit : 4'd0;
  assign way_busy = inflight_busy | s3_busy | drain_marked;

  generate
    if (DRAINS != 0) begin : g_inflight
      mw_flw_inflight #(
          .SLOTS  (SLOTS),
          .ENTRIES(INFLIGHT_ENTRIES)
      ) u_inflight (
          .clk            (clk),
          .rst_n          (rst_n),
          .inc_valid      (inflight_take),
          .inc_slot       ({s3_slot[SLOT_BITS-1:2], s3_way}),
          .inc_ready      (inflight_ready),
          .flush_inc_valid(flush_inc_valid),
          .flush_inc_slot (fill_slot[SLOT_BITS-1:0]),
          .flush_inc_ready(flush_inc_ready),
          .dec_valid      (drain_valid && (drain_kind == DRAIN_PASS)),
          .dec_slot       (drain_slot[SLOT_BITS-1:0]),
          .query_set      (s2_set),
          .busy           (inflight_busy),
          .dec_unknown    (inflight_pass_unknown)
      );
    end else begin : g_no_inflight
      assign inflight_ready = 1'b1;
      assign flush_inc_ready = 1'b1;
      assign inflight_busy = 4'd0;
      assign inflight_pass_unknown = 1'b0;
    end
  endgenerate

  // Park writes and the victim's pending eviction
  assign append_valid = s3_advance && s3_start && s3_park;
  assign end_valid = s3_advance && s3_end_parked;
  assign pev_alloc_valid = s3_advance && s3_victim && s3_evict;

  // Results of the FLUSH operations
  assign flush_find_valid = s3_advance && s3_flush_find;
  assign flush_find_found = flush_found;
  assign flush_insert_valid = s2_advance && (s2_op == OP_FLUSH_INSERT);

  // ---------------------------------------------------------------------------
  // Output: FILL tokens go only between packets
  // A record offered and not taken is offered again, so the choice is held
  reg dn_open;
  reg dn_hold_out;
  assign fill_pick = !dn_open && !dn_hold_out && fill_valid &&
      (!fill_flush || fill_none || flush_counted);
  assign fill_take = fill_pick && dn_ready;
  assign fill_ready = fill_take;
  assign out_pop = !fill_pick && dn_ready;

  assign dn_valid = fill_pick || out_valid;
  assign dn_type = fill_pick ? (fill_flush ? REC_FLUSH : REC_FILL) : head_type;
  assign dn_slot = fill_pick ? fill_slot : head_slot;
  assign dn_flow = fill_pick ? fill_flow : head_flow;
  // Zero extension of the handler number, upper bits unused
  /* verilator lint_off UNUSEDSIGNAL */
  wire [REC_TAG_W+H_W-1:0] fill_tag_wide = {{REC_TAG_W{1'b0}}, fill_handler};
  /* verilator lint_on UNUSEDSIGNAL */
  assign dn_tag  = (fill_pick && !fill_flush) ? fill_tag_wide[REC_TAG_W-1:0] : {REC_TAG_W{1'b0}};
  assign dn_data = !fill_pick ? head_data : fill_flush ? flush_fill_data : fill_data;

  wire dn_fire = dn_valid && dn_ready;
  assign flush_record_sent = dn_fire && (dn_type == REC_FLUSH);
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dn_hold_out <= 1'b0;
    end else begin
      dn_hold_out <= out_valid && !fill_pick && !dn_ready;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dn_open <= 1'b0;
    end else if (dn_fire && !fill_pick) begin
      if (head_type == REC_START) begin
        dn_open <= 1'b1;
      end else if (head_type == REC_END) begin
        dn_open <= 1'b0;
      end
    end
  end

  assign slot_ready_valid = dn_fire && !fill_pick && head_evict;

  // The inflight count is read by the bound checker only. A small cache uses only the low
  // bits of the drain slot.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inflight = &{1'b0, inflight_take, drain_slot};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
