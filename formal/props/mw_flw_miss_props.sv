// Proof harness of the miss handlers: one handler per bucket
//
// Of two handlers that have left their wait and not yet released their buckets, none names
// a bucket of the other, and no other holder names the third bucket of a relocation. The
// rest of mw_flw, the DRAM and mw_vdt are played by small models that
// answer only what the handlers asked for: read beats only for a request in flight on that
// tag, B responses only for a write on that tag, an AGE, FLUSH or INVALIDATE result only for
// an operation taken, and an evicted context only for a pending eviction. We use two buckets
// so that every pair of handlers can collide.
module mw_flw_miss_props #(
    parameter integer SLOTS = 16,
    parameter integer HANDLERS = 2,
    parameter integer PENDING_EVICTS = 2,
    parameter integer STASH_ENTRIES = 2
) (
    input wire clk,
    input wire rst_n,
    input wire flow_start,
    input wire [15:0] tick,
    input wire [15:0] idle_timeout,
    input wire [15:0] close_timeout,
    // Lookup pipeline
    input wire alloc_valid,
    input wire [$clog2(HANDLERS)-1:0] alloc_handler,
    input wire [21:0] alloc_bucket_a,
    input wire [21:0] alloc_bucket_b,
    input wire [31:0] alloc_fingerprint,
    input wire [12:0] alloc_slot,
    input wire [7:0] alloc_epoch,
    input wire [296:0] alloc_key,
    input wire alloc_slot_ready,
    input wire alloc_near,
    input wire drain_alloc_valid,
    input wire drain_hold_valid,
    input wire drain_release_valid,
    input wire [$clog2(HANDLERS)-1:0] drain_handler,
    input wire [12:0] drain_slot,
    input wire slot_ready_valid,
    input wire [$clog2(HANDLERS)-1:0] slot_ready_handler,
    input wire fill_ready,
    input wire inv_take,
    input wire [$clog2(HANDLERS)-1:0] inv_take_handler,
    input wire inv_done_valid,
    input wire [$clog2(HANDLERS)-1:0] inv_done_handler,
    input wire release_valid,
    input wire [$clog2(HANDLERS)-1:0] release_handler,
    input wire pev_alloc_valid,
    input wire [23:0] pev_alloc_flow,
    input wire pev_alloc_static,
    input wire pev_alloc_discard,
    input wire [$clog2(HANDLERS)-1:0] pev_alloc_handler,
    input wire [1:0] pev_alloc_way,
    // FLUSH requests and their pipeline operations
    input wire flush_alloc_req,
    input wire [23:0] flush_alloc_flow,
    input wire flush_op_take,
    input wire flush_result,
    input wire flush_find_found,
    input wire flush_insert_take,
    input wire [12:0] flush_insert_slot,
    input wire flush_insert_ready,
    // Aging
    input wire visit_req,
    input wire [21:0] visit_bucket,
    input wire age_op_take,
    input wire age_result_valid,
    input wire [$clog2(HANDLERS)-1:0] age_result_handler,
    input wire age_result_cached,
    input wire age_result_evict,
    // DRAM
    input wire mem_rd_ready,
    input wire mem_rdat_valid,
    input wire [5:0] mem_rdat_tag,
    input wire [511:0] mem_rdat_data,
    input wire mem_rdat_err,
    input wire mem_wr_ready,
    input wire mem_wdat_ready,
    input wire mem_b_valid,
    input wire [5:0] mem_b_tag,
    input wire mem_b_err,
    // Evicted contexts and staging entries
    input wire ev_valid,
    input wire ev_pick,
    input wire [1023:0] ev_ctx,
    input wire ev_static_dirty,
    input wire stage_done_valid,
    input wire [5:0] stage_done_handler
);

  localparam integer H = HANDLERS;
  localparam integer H_W = $clog2(HANDLERS);
  localparam integer E = PENDING_EVICTS;
  localparam integer BUCKETS_LOG2 = 1;
  localparam [21:0] BUCKETS = 22'd2;
  localparam [23:0] FLOWS = 24'd16;
  localparam [39:0] DIR_BASE = 40'h00_0000_0000;
  localparam [39:0] CTX_BASE = 40'h01_0000_0000;
  localparam [39:0] SET_BASE = 40'h04_0000_0000;
  localparam [39:0] STASH_BASE = 40'h10_0000_0000;
  localparam [5:0] PH_WAIT = 6'd1;

  wire flush_alloc_take;
  wire flush_op_valid;
  wire flush_op_insert;
  wire [H_W-1:0] flush_op_handler;
  wire visit_take;
  wire age_op_valid;
  wire [H_W-1:0] age_op_handler;
  wire [H-1:0] handler_draining;
  wire [H-1:0] handler_active;
  wire [H-1:0] handler_fail;
  wire [H-1:0] handler_replay;
  wire [H-1:0] handler_done;
  wire [H-1:0] handler_inv_req;
  wire [H-1:0] handler_attached;
  wire free_any;
  wire fill_valid;
  wire pev_room;
  wire mem_rd_valid;
  wire [7:0] mem_rd_len;
  wire [5:0] mem_rd_tag;
  wire mem_wr_valid;
  wire [5:0] mem_wr_tag;
  wire mem_wdat_valid;
  wire mem_wdat_last;
  wire ev_ready;
  wire sweep_done;

  reg flush_kind;
  wire flush_find_valid = flush_result && !flush_kind;
  wire flush_insert_valid = flush_result && flush_kind;
  wire [23:0] ev_flow;
  wire rdat_last;

  /* verilator lint_off PINCONNECTEMPTY */
  mw_flw_miss #(
      .SLOTS         (SLOTS),
      .HANDLERS      (HANDLERS),
      .PENDING_EVICTS(PENDING_EVICTS),
      .STASH_ENTRIES (STASH_ENTRIES),
      .MARK_HANDLERS (0)
  ) dut (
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
      .flush_alloc_flow   (flush_alloc_flow),
      .flush_alloc_take   (flush_alloc_take),
      .flush_op_valid     (flush_op_valid),
      .flush_op_insert    (flush_op_insert),
      .flush_op_handler   (flush_op_handler),
      .flush_op_set       (),
      .flush_key          (),
      .flush_find_valid   (flush_find_valid),
      .flush_find_found   (flush_find_found),
      .flush_insert_valid (flush_insert_valid),
      .flush_insert_take  (flush_insert_take),
      .flush_insert_slot  (flush_insert_slot),
      .flush_insert_ready (flush_insert_ready),
      .flush_retry        (),
      .visit_req          (visit_req),
      .visit_bucket       (visit_bucket),
      .visit_take         (visit_take),
      .visit_skip         (),
      .visit_done         (),
      .age_op_valid       (age_op_valid),
      .age_op_handler     (age_op_handler),
      .age_op_slot        (),
      .age_op_flow        (),
      .age_op_probe       (),
      .age_op_take        (age_op_take),
      .age_result_valid   (age_result_valid),
      .age_result_handler (age_result_handler),
      .age_result_cached  (age_result_cached),
      .age_result_evict   (age_result_evict),
      .idle_timeout       (idle_timeout),
      .close_timeout      (close_timeout),
      .drain_alloc_valid  (drain_alloc_valid),
      .drain_hold_valid   (drain_hold_valid),
      .drain_release_valid(drain_release_valid),
      .drain_handler      (drain_handler),
      .drain_slot         (drain_slot),
      .handler_draining   (handler_draining),
      .handler_active     (handler_active),
      .handler_gen        (),
      .handler_slot       (),
      .handler_new        (),
      .handler_fail       (handler_fail),
      .handler_dram_err   (),
      .handler_replay     (handler_replay),
      .handler_done       (handler_done),
      .handler_inv_req    (handler_inv_req),
      .handler_filling    (),
      .handler_attached   (handler_attached),
      .free_any           (free_any),
      .free_index         (),
      .spare              (),
      .slot_ready_valid   (slot_ready_valid),
      .slot_ready_handler (slot_ready_handler),
      .fill_valid         (fill_valid),
      .fill_ready         (fill_ready),
      .fill_slot          (),
      .fill_flow          (),
      .fill_handler       (),
      .fill_data          (),
      .fill_epoch         (),
      .fill_tick          (),
      .fill_new           (),
      .fill_flush         (),
      .fill_none          (),
      .fill_last          (),
      .fill_closed        (),
      .inv_done_valid     (inv_done_valid),
      .inv_done_handler   (inv_done_handler),
      .release_valid      (release_valid),
      .release_handler    (release_handler),
      .pev_alloc_valid    (pev_alloc_valid),
      .pev_alloc_flow     (pev_alloc_flow),
      .pev_alloc_static   (pev_alloc_static),
      .pev_alloc_discard  (pev_alloc_discard),
      .pev_alloc_handler  (pev_alloc_handler),
      .pev_alloc_way      (pev_alloc_way),
      .pev_room           (pev_room),
      .mem_rd_valid       (mem_rd_valid),
      .mem_rd_ready       (mem_rd_ready),
      .mem_rd_addr        (),
      .mem_rd_len         (mem_rd_len),
      .mem_rd_tag         (mem_rd_tag),
      .mem_rdat_valid     (mem_rdat_valid),
      .mem_rdat_data      (mem_rdat_data),
      .mem_rdat_tag       (mem_rdat_tag),
      .mem_rdat_last      (rdat_last),
      .mem_rdat_err       (mem_rdat_err),
      .mem_rdat_free      (),
      .mem_wr_valid       (mem_wr_valid),
      .mem_wr_ready       (mem_wr_ready),
      .mem_wr_addr        (),
      .mem_wr_len         (),
      .mem_wr_tag         (mem_wr_tag),
      .mem_wdat_valid     (mem_wdat_valid),
      .mem_wdat_ready     (mem_wdat_ready),
      .mem_wdat_data      (),
      .mem_wdat_last      (mem_wdat_last),
      .mem_b_valid        (mem_b_valid),
      .mem_b_tag          (mem_b_tag),
      .mem_b_err          (mem_b_err),
      .ev_valid           (ev_valid),
      .ev_ready           (ev_ready),
      .ev_flow            (ev_flow),
      .ev_ctx             (ev_ctx),
      .ev_static_dirty    (ev_static_dirty),
      .stg_valid          (),
      .stg_handler        (),
      .stg_line           (),
      .stg_data           (),
      .stage_done_valid   (stage_done_valid),
      .stage_done_handler (stage_done_handler),
      .dir_base           (DIR_BASE),
      .ctx_base           (CTX_BASE),
      .set_base           (SET_BASE),
      .stash_base         (STASH_BASE),
      .buckets_log2       (BUCKETS_LOG2[4:0]),
      .flow_start         (flow_start),
      .tick               (tick),
      .sweep_done         (sweep_done),
      .event_new          (),
      .event_full         (),
      .event_dram_err     (),
      .event_stash        ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @* if (!started) assume (!rst_n);

  // ---------------------------------------------------------------------------
  // Handler table, read through the hierarchy in this block only
  reg [5:0] phase[0:H-1];
  reg [21:0] bucket_a[0:H-1];
  reg [21:0] bucket_b[0:H-1];
  reg [H-1:0] released;
  reg [H-1:0] wait_for[0:H-1];
  integer h;

  always @* begin
    for (h = 0; h < H; h = h + 1) begin
      phase[h] = dut.phase[h];
      bucket_a[h] = dut.bucket_a[h];
      bucket_b[h] = dut.bucket_b[h];
      wait_for[h] = dut.wait_for[h];
    end
    released = dut.released;
  end

  wire reloc_claim = dut.reloc_claim;
  wire [H_W-1:0] reloc_owner = dut.reloc_owner;
  wire [21:0] reloc_bucket = dut.reloc_bucket;

  // ---------------------------------------------------------------------------
  // DRAM reads: per tag, up to two requests in flight, answered in order within the tag
  reg [1:0] rd_count[0:H-1];
  reg [7:0] rd_len[0:2*H-1];
  reg [7:0] rd_beat[0:H-1];
  wire rd_take = mem_rd_valid && mem_rd_ready;
  wire [H_W-1:0] rd_tag = mem_rd_tag[H_W-1:0];
  wire [H_W-1:0] rdat_tag = mem_rdat_tag[H_W-1:0];
  assign rdat_last = (rd_beat[rdat_tag] == rd_len[2*rdat_tag]);
  wire rdat_take = mem_rdat_valid && rst_n;
  integer t;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (t = 0; t < H; t = t + 1) begin
        rd_count[t] <= 2'd0;
        rd_beat[t]  <= 8'd0;
      end
    end else begin
      if (rdat_take) begin
        if (rdat_last) begin
          rd_beat[rdat_tag]  <= 8'd0;
          rd_len[2*rdat_tag] <= rd_len[2*rdat_tag+1];
        end else begin
          rd_beat[rdat_tag] <= rd_beat[rdat_tag] + 8'd1;
        end
      end
      if (rd_take) begin
        if (rd_count[rd_tag] == 2'd0 || (rd_count[rd_tag] == 2'd1 && rdat_take &&
                                          rdat_last && rdat_tag == rd_tag)) begin
          rd_len[2*rd_tag] <= mem_rd_len;
        end else begin
          rd_len[2*rd_tag+1] <= mem_rd_len;
        end
      end
      for (t = 0; t < H; t = t + 1) begin
        rd_count[t] <= rd_count[t] + (rd_take && rd_tag == t) -
            (rdat_take && rdat_last && rdat_tag == t);
      end
    end
  end

  // The DRAM holds back a third request on one tag rather than overflow the model
  always @* begin
    if (mem_rdat_valid) begin
      assume (mem_rdat_tag < H);
      assume (rd_count[rdat_tag] != 2'd0);
    end
    if (rd_take) assume (mem_rd_tag < H && rd_count[rd_tag] != 2'd2);
  end

  // ---------------------------------------------------------------------------
  // DRAM writes: B responses only for a tag with a write whose data has been sent
  reg [2:0] wr_count[0:63];
  reg [2:0] wr_data_done;
  wire wr_take = mem_wr_valid && mem_wr_ready;
  wire wdat_done = mem_wdat_valid && mem_wdat_ready && mem_wdat_last;
  integer w;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (w = 0; w < 64; w = w + 1) wr_count[w] <= 3'd0;
      wr_data_done <= 3'd0;
    end else begin
      for (w = 0; w < 64; w = w + 1) begin
        wr_count[w] <= wr_count[w] + (wr_take && mem_wr_tag == w) - (mem_b_valid && mem_b_tag == w);
      end
      wr_data_done <= wr_data_done + wdat_done - mem_b_valid;
    end
  end

  always @* begin
    if (mem_b_valid) begin
      assume (wr_count[mem_b_tag] != 3'd0);
      assume (wr_data_done != 3'd0);
    end
    if (wr_take) assume (wr_count[mem_wr_tag] != 3'd7);
    if (wdat_done) assume (wr_data_done != 3'd7);
  end

  // ---------------------------------------------------------------------------
  // AGE operations in the lookup pipeline: one result per operation taken
  reg [H-1:0] age_out;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_out <= {H{1'b0}};
    end else begin
      if (age_result_valid) age_out[age_result_handler] <= 1'b0;
      if (age_op_take) age_out[age_op_handler] <= 1'b1;
    end
  end

  always @* begin
    if (age_op_take) assume (age_op_valid);
    if (age_result_valid) assume (age_out[age_result_handler]);
  end

  // ---------------------------------------------------------------------------
  // FLUSH: one request in service, one pipeline operation at a time, one result each
  reg flush_busy;
  reg [H_W-1:0] flush_handler;
  reg flush_out;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_busy <= 1'b0;
      flush_handler <= {H_W{1'b0}};
      flush_out <= 1'b0;
      flush_kind <= 1'b0;
    end else begin
      if (flush_alloc_take) begin
        flush_busy <= 1'b1;
        flush_handler <= dut.free_index;
      end else if (release_valid && release_handler == flush_handler) begin
        flush_busy <= 1'b0;
      end
      if (flush_op_take) begin
        flush_out  <= 1'b1;
        flush_kind <= flush_op_insert;
      end else if (flush_result) begin
        flush_out <= 1'b0;
      end
    end
  end

  // mw_flw_flush holds a request and its flow until the take
  reg flush_waiting;
  reg [23:0] flush_waiting_flow;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_waiting <= 1'b0;
      flush_waiting_flow <= 24'd0;
    end else begin
      flush_waiting <= flush_alloc_req && !flush_alloc_take;
      flush_waiting_flow <= flush_alloc_flow;
    end
  end

  always @* begin
    if (flush_waiting) assume (flush_alloc_req && (flush_alloc_flow == flush_waiting_flow));
    if (flush_alloc_req) assume (!flush_busy && sweep_done && flush_alloc_flow < FLOWS);
    if (flush_op_take) assume (flush_op_valid && !flush_out);
    if (flush_result) assume (flush_out);
    if (flush_insert_valid) assume (flush_insert_slot < SLOTS);
  end

  // ---------------------------------------------------------------------------
  // Evicted contexts come back once for each pending eviction
  reg [E-1:0] ev_pending;
  reg [23:0] ev_pending_flow[0:E-1];
  wire ev_slot = (E > 1) ? ev_pick : 1'b0;
  assign ev_flow = ev_pending_flow[ev_slot];
  reg pev_free_found;
  reg [E-1:0] pev_free;
  integer e;

  always @* begin
    pev_free_found = 1'b0;
    pev_free = {E{1'b0}};
    for (e = 0; e < E; e = e + 1) begin
      if (!ev_pending[e] && !pev_free_found) begin
        pev_free_found = 1'b1;
        pev_free[e] = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_pending <= {E{1'b0}};
    end else begin
      if (ev_valid && ev_ready) ev_pending[ev_slot] <= 1'b0;
      for (e = 0; e < E; e = e + 1) begin
        if (pev_alloc_valid && pev_free[e]) begin
          ev_pending[e] <= 1'b1;
          ev_pending_flow[e] <= pev_alloc_flow;
        end
      end
    end
  end

  always @* begin
    if (ev_valid) assume (ev_pending[ev_slot]);
    if (pev_alloc_valid) begin
      assume (pev_room && pev_free_found);
      assume (pev_alloc_flow < FLOWS && pev_alloc_handler < H);
    end
  end

  // ---------------------------------------------------------------------------
  // INVALIDATE operations: the pipeline entry may take several for one handler while its
  // request is still up, and every one of them has passed stage 2 before the handler's
  // replayed packets can enter, so none is in flight when the handler is freed
  reg [1:0] inv_out[0:H-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (h = 0; h < H; h = h + 1) inv_out[h] <= 2'd0;
    end else begin
      for (h = 0; h < H; h = h + 1) begin
        inv_out[h] <= inv_out[h] + (inv_take && inv_take_handler == h) -
            (inv_done_valid && inv_done_handler == h);
      end
    end
  end

  always @* begin
    if (inv_take) assume (handler_inv_req[inv_take_handler] && inv_out[inv_take_handler] != 2'd3);
    if (inv_done_valid) assume (inv_out[inv_done_handler] != 2'd0);
    if (release_valid) assume (inv_out[release_handler] == 2'd0);
  end

  // ---------------------------------------------------------------------------
  // Lookup pipeline: one stage-2 operation a cycle, on handlers in the right state
  always @* begin
    assume (alloc_handler < H && drain_handler < H && slot_ready_handler < H);
    assume (inv_take_handler < H && inv_done_handler < H && release_handler < H);
    assume (age_result_handler < H && pev_alloc_handler < H);
    if (alloc_valid) begin
      assume (sweep_done && !handler_active[alloc_handler]);
      assume (alloc_bucket_a < BUCKETS && alloc_bucket_b < BUCKETS && alloc_slot < SLOTS);
    end
    if (visit_req) assume (sweep_done && visit_bucket < BUCKETS);
    if (drain_alloc_valid)
      assume (sweep_done && !handler_active[drain_handler] && drain_slot < SLOTS);
    if (drain_hold_valid) begin
      assume (handler_replay[drain_handler] && !handler_fail[drain_handler]);
      assume (handler_attached[drain_handler]);
    end
    if (drain_release_valid) assume (handler_draining[drain_handler]);
    if (release_valid) assume (handler_done[release_handler] && handler_active[release_handler]);
    if (slot_ready_valid) assume (handler_active[slot_ready_handler]);
    if (stage_done_valid) assume (stage_done_handler < H);
    assume ($countones(
        {alloc_valid, drain_alloc_valid, drain_hold_valid, drain_release_valid,
                        flush_result, age_result_valid, inv_done_valid}
    ) <= 1);
  end

  // ---------------------------------------------------------------------------
  // Properties
  integer i;
  integer j;

  // One handler per bucket: of two handlers past their wait, at most one holds a bucket
  reg [H-1:0] owner;

  always @* begin
    for (h = 0; h < H; h = h + 1) begin
      owner[h] = handler_active[h] && !released[h] && (phase[h] != PH_WAIT);
    end
  end

  always @* begin
    if (started && rst_n) begin
      for (i = 0; i < H; i = i + 1) begin
        for (j = i + 1; j < H; j = j + 1) begin
          if (owner[i] && owner[j]) begin
            assert (bucket_a[i] != bucket_a[j] && bucket_a[i] != bucket_b[j]);
            assert (bucket_b[i] != bucket_a[j] && bucket_b[i] != bucket_b[j]);
          end
        end
        if (reloc_claim && owner[i] && reloc_owner != i) begin
          assert (bucket_a[i] != reloc_bucket && bucket_b[i] != reloc_bucket);
        end
      end
    end
  end

  // Invariants of the handler table: an idle handler is free, a handler past its wait waits for
  // nobody, a handler waits only for holders, and of two holders of one bucket one waits for
  // the other. The relocation owner and the models agree with the handler phases.
  localparam [5:0] PH_IDLE = 6'd0;
  localparam [5:0] PH_FILL = 6'd13;
  localparam [5:0] PH_FLUSH_FIND = 6'd20;
  localparam [5:0] PH_FLUSH_INSERT = 6'd21;
  localparam [5:0] PH_AGE_FIND = 6'd24;
  localparam [5:0] PH_MOVE_FIND = 6'd28;
  localparam [5:0] PH_RELOC_PROBE = 6'd35;
  localparam [5:0] PH_LAST = 6'd40;
  localparam [5:0] PH_DISPATCH = 6'd14;
  localparam [5:0] PH_FAIL = 6'd15;
  localparam [5:0] PH_FAIL_DISPATCH = 6'd16;
  localparam [5:0] PH_DRAIN = 6'd19;
  localparam [5:0] PH_CTX_REQ = 6'd6;
  localparam [5:0] PH_CTX_DONE = 6'd8;
  localparam [5:0] PH_RELOC_PICK = 6'd31;
  localparam [5:0] PH_RELOC_CHECK = 6'd32;
  localparam [5:0] PH_STASH_WAIT = 6'd18;
  localparam [5:0] PH_DIR_A = 6'd2;
  localparam [5:0] PH_DIR_WAIT = 6'd4;
  localparam [5:0] PH_SET_REQ = 6'd9;
  localparam [5:0] PH_READY = 6'd12;
  localparam [5:0] PH_AGE_NEXT = 6'd22;
  localparam [5:0] PH_MOVE_COPY_B = 6'd30;
  localparam [5:0] PH_MOVE_WAIT = 6'd27;
  localparam [5:0] PH_AGE_LINE = 6'd23;

  wire act_valid = dut.act_valid;
  wire stash_compare = dut.u_dir.compare_valid;
  wire [H_W-1:0] stash_compare_handler = dut.u_dir.compare_handler;
  wire stash_found = dut.u_dir.found_valid;
  wire [H_W-1:0] stash_found_handler = dut.u_dir.found_handler;
  wire move_compare = dut.u_dir.move_compare_valid;
  wire [H_W-1:0] move_compare_handler = dut.u_dir.move_compare_handler;
  wire move_found = dut.u_dir.move_found_valid;
  wire [H_W-1:0] move_found_handler = dut.u_dir.move_found_handler;
  wire reloc_candidate = dut.u_dir.reloc_cand_valid;
  wire way_loading = dut.u_visit.way_loading;
  wire [H_W-1:0] way_loading_handler = dut.u_visit.way_loading_handler;
  wire [H_W-1:0] act = dut.act;
  wire [H_W-1:0] flush_owner = dut.flush_owner;
  wire [H_W-1:0] fill_handler = dut.fill_handler;
  reg shared;

  // Phases that a visit and a FLUSH handler pass through
  reg [63:0] visit_phase;
  reg [63:0] flush_phase;

  always @* begin
    visit_phase = 64'd0;
    visit_phase[PH_WAIT] = 1'b1;
    visit_phase[PH_DIR_A] = 1'b1;
    visit_phase[PH_DIR_WAIT] = 1'b1;
    visit_phase[PH_CTX_REQ] = 1'b1;
    visit_phase[PH_CTX_REQ+1] = 1'b1;
    visit_phase[PH_CTX_DONE] = 1'b1;
    visit_phase[PH_DISPATCH] = 1'b1;
    visit_phase[PH_DRAIN] = 1'b1;
    for (i = PH_AGE_NEXT; i <= PH_MOVE_COPY_B; i = i + 1) visit_phase[i] = 1'b1;
    flush_phase = 64'd0;
    flush_phase[PH_WAIT] = 1'b1;
    flush_phase[PH_DIR_A] = 1'b1;
    flush_phase[PH_DIR_WAIT] = 1'b1;
    flush_phase[PH_CTX_REQ] = 1'b1;
    flush_phase[PH_CTX_REQ+1] = 1'b1;
    flush_phase[PH_CTX_DONE] = 1'b1;
    flush_phase[PH_SET_REQ] = 1'b1;
    flush_phase[PH_SET_REQ+1] = 1'b1;
    flush_phase[PH_READY] = 1'b1;
    flush_phase[PH_FILL] = 1'b1;
    flush_phase[PH_DISPATCH] = 1'b1;
    flush_phase[PH_DRAIN] = 1'b1;
    flush_phase[PH_FLUSH_FIND] = 1'b1;
    flush_phase[PH_FLUSH_INSERT] = 1'b1;
  end

  always @* begin
    if (started && rst_n) begin
      for (i = 0; i < H; i = i + 1) begin
        if (!handler_active[i]) assert (phase[i] == PH_IDLE);
        if (handler_active[i] && released[i])
          assert (phase[i] == PH_DISPATCH || phase[i] == PH_DRAIN);
        if (handler_active[i] && phase[i] != PH_WAIT) assert (wait_for[i] == {H{1'b0}});
        assert (!wait_for[i][i]);
        for (j = 0; j < H; j = j + 1) begin
          if (wait_for[i][j]) assert (handler_active[j] && !released[j]);
          shared = bucket_a[i] == bucket_a[j] || bucket_a[i] == bucket_b[j] ||
              bucket_b[i] == bucket_a[j] || bucket_b[i] == bucket_b[j];
          if (i != j && handler_active[i] && handler_active[j] && !released[i] && !released[j] &&
              shared) begin
            assert (wait_for[i][j] || wait_for[j][i]);
          end
        end
        if (handler_active[i]) assert (!(dut.age[i] && dut.flush[i]));
        if (handler_active[i] && (dut.age[i] || dut.flush[i])) assert (dut.one_line[i]);
        if (handler_active[i] && dut.age[i]) assert (visit_phase[phase[i]]);
        if (handler_active[i] && dut.flush[i]) assert (flush_phase[phase[i]]);
        if (handler_active[i] && !dut.age[i] && !dut.flush[i]) begin
          assert (phase[i] < PH_FLUSH_FIND || phase[i] > PH_MOVE_COPY_B);
        end
        if (inv_out[i] != 2'd0) begin
          assert (handler_active[i] && !released[i]);
          assert (phase[i] == PH_FAIL || phase[i] == PH_FAIL_DISPATCH);
        end
        if (age_out[i]) begin
          assert (handler_active[i]);
          assert (phase[i] == PH_AGE_FIND || phase[i] == PH_MOVE_FIND || phase[i] == PH_RELOC_PROBE);
        end
        if (reloc_claim && handler_active[i] && !released[i] && reloc_owner != i &&
            (bucket_a[i] == reloc_bucket || bucket_b[i] == reloc_bucket)) begin
          assert (wait_for[i][reloc_owner]);
        end
      end
      for (i = 0; i < H; i = i + 1) assert (phase[i] <= PH_LAST);
      if (reloc_claim) assert (dut.reloc_busy);
      if (dut.reloc_busy) begin
        assert (handler_active[reloc_owner] && !released[reloc_owner]);
        assert (!dut.age[reloc_owner] && !dut.flush[reloc_owner]);
        assert ((reloc_claim && phase[reloc_owner] >= PH_CTX_REQ && phase[reloc_owner] <= PH_CTX_DONE) ||
                (phase[reloc_owner] >= PH_RELOC_PICK && phase[reloc_owner] < PH_LAST));
        if (phase[reloc_owner] > PH_RELOC_CHECK && phase[reloc_owner] < PH_LAST)
          assert (reloc_claim);
        if (phase[reloc_owner] == PH_RELOC_PICK || phase[reloc_owner] == PH_RELOC_CHECK) begin
          assert (!reloc_claim);
        end
      end
      for (i = 0; i < H; i = i + 1) begin
        if (phase[i] >= PH_RELOC_PICK && phase[i] < PH_LAST) begin
          assert (dut.reloc_busy && reloc_owner == i);
        end
      end
      assert (flush_owner < H && reloc_owner < H && act < H && fill_handler < H);
      assert (stash_compare_handler < H && stash_found_handler < H && way_loading_handler < H);
      assert (move_compare_handler < H && move_found_handler < H && flush_handler < H);
      if (act_valid) assert (handler_active[act]);
      if (act_valid && phase[act] == PH_WAIT) assert (wait_for[act] == {H{1'b0}});
      if (stash_compare)
        assert (handler_active[stash_compare_handler] && phase[stash_compare_handler] == PH_STASH_WAIT);
      if (stash_found)
        assert (handler_active[stash_found_handler] && phase[stash_found_handler] == PH_STASH_WAIT);
      if (move_compare)
        assert (handler_active[move_compare_handler] && phase[move_compare_handler] == PH_MOVE_WAIT);
      if (move_found)
        assert (handler_active[move_found_handler] && phase[move_found_handler] == PH_MOVE_WAIT);
      if (reloc_candidate) assert (dut.reloc_busy && phase[reloc_owner] == PH_RELOC_CHECK);
      if (way_loading)
        assert (handler_active[way_loading_handler] && phase[way_loading_handler] == PH_AGE_LINE);
      if (flush_out) assert (flush_busy);
      if (flush_busy)
        assert (flush_handler == flush_owner && handler_active[flush_owner] && dut.flush[flush_owner]);
      for (i = 0; i < H; i = i + 1) begin
        if (phase[i] == PH_FLUSH_FIND || phase[i] == PH_FLUSH_INSERT) assert (dut.flush[i]);
        if (handler_active[i] && dut.flush[i]) assert (flush_busy && flush_owner == i);
      end
      if (flush_out) begin
        assert (handler_active[flush_owner]);
        assert (phase[flush_owner] == PH_FLUSH_FIND || phase[flush_owner] == PH_FLUSH_INSERT);
        assert (flush_kind == (phase[flush_owner] == PH_FLUSH_INSERT));
      end
      if (fill_valid) assert (handler_active[fill_handler] && phase[fill_handler] == PH_FILL);
      assert (dut.u_visit.age_out == age_out);
    end
  end

endmodule
