// Formal properties of the flow cache's in-flight table, miss handlers and park buffer, as
// concurrent SVA

// Several checkers share this file
/* verilator lint_off DECLFILENAME */

// Every slot has its own count of STARTs and FLUSH records in flight, so the table is checked for all of them
// each cycle rather than for one followed slot.
module mw_formal_flw_chk #(
    parameter int SLOTS = 8192
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     inc_valid,
    input logic [$clog2(SLOTS)-1:0] inc_slot,
    input logic                     inc_ready,
    input logic                     flush_inc_valid,
    input logic [$clog2(SLOTS)-1:0] flush_inc_slot,
    input logic                     flush_inc_ready,
    input logic                     dec_valid,
    input logic [$clog2(SLOTS)-1:0] dec_slot,
    input logic [$clog2(SLOTS)-3:0] query_set,
    input logic [              3:0] busy,
    input logic                     dec_unknown
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic [6:0] in_flight[SLOTS];
  logic inc_take;
  logic flush_take;

  assign inc_take   = inc_valid && inc_ready;
  assign flush_take = flush_inc_valid && flush_inc_ready;

  logic dec_take;
  assign dec_take = dec_valid && in_flight[dec_slot] != '0;

  function automatic logic [6:0] delta(input logic [$clog2(SLOTS)-1:0] s);
    return 7'(inc_take && inc_slot == s) + 7'(flush_take && flush_inc_slot == s) -
        7'(dec_take && dec_slot == s);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < SLOTS; s++) in_flight[s] <= '0;
    end else begin
      // Writes that name one slot all write the same sum
      if (dec_take) in_flight[dec_slot] <= in_flight[dec_slot] + delta(dec_slot);
      if (flush_take)
        in_flight[flush_inc_slot] <= in_flight[flush_inc_slot] + delta(flush_inc_slot);
      if (inc_take) in_flight[inc_slot] <= in_flight[inc_slot] + delta(inc_slot);
    end
  end

  // Rules of the two sides
  a_fml_pass_in_flight :
  assert property (dec_valid |-> in_flight[dec_slot] != '0);
  a_fml_count_room :
  assert property (inc_valid |-> in_flight[inc_slot] < 7'd62);
  a_fml_flush_count_room :
  assert property (flush_inc_valid |-> in_flight[flush_inc_slot] < 7'd62);

  // A slot with a START in flight is busy, and only such a slot
  for (genvar w = 0; w < 4; w++) begin : g_way
    a_fml_busy :
    assert property (busy[w] == (in_flight[{query_set, 2'(w)}] != '0));
  end

  a_fml_pass_known :
  assert property (dec_valid && in_flight[dec_slot] != '0 |-> !dec_unknown);
  a_fml_inc_known :
  assert property (inc_valid && in_flight[inc_slot] != '0 |-> inc_ready);
  a_fml_flush_inc_known :
  assert property (flush_inc_valid && in_flight[flush_inc_slot] != '0 |-> flush_inc_ready);

endmodule

bind mw_flw_inflight mw_formal_flw_chk #(
    .SLOTS(SLOTS)
) u_formal_flw_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .inc_valid      (inc_valid),
    .inc_slot       (inc_slot),
    .inc_ready      (inc_ready),
    .flush_inc_valid(flush_inc_valid),
    .flush_inc_slot (flush_inc_slot),
    .flush_inc_ready(flush_inc_ready),
    .dec_valid      (dec_valid),
    .dec_slot       (dec_slot),
    .query_set      (query_set),
    .busy           (busy),
    .dec_unknown    (dec_unknown)
);

// Formal properties of the miss handlers, as concurrent SVA. A handler owns its buckets from
// the end of its wait until it releases them, and no two owners share a bucket. Every
// context read in flight names another flow. The rules that the proof assumes of the lookup
// pipeline and the DRAM are asserted here.
module mw_formal_flw_miss_chk #(
    parameter int H = 64,
    parameter int STASH = 256
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [        H-1:0] active,
    input logic [        H-1:0] released,
    input logic [          5:0] phase              [H],
    input logic [         21:0] bucket_a           [H],
    input logic [         21:0] bucket_b           [H],
    input logic                 reloc_claim,
    input logic [          5:0] reloc_owner,
    input logic [         21:0] reloc_bucket,
    input logic                 alloc_valid,
    input logic [$clog2(H)-1:0] alloc_handler,
    input logic                 drain_alloc_valid,
    input logic                 drain_hold_valid,
    input logic                 drain_release_valid,
    input logic [$clog2(H)-1:0] drain_handler,
    input logic                 release_valid,
    input logic [$clog2(H)-1:0] release_handler,
    input logic                 inv_done_valid,
    input logic                 slot_ready_valid,
    input logic [$clog2(H)-1:0] slot_ready_handler,
    input logic [        H-1:0] handler_done,
    input logic [        H-1:0] handler_replay,
    input logic [        H-1:0] handler_fail,
    input logic [        H-1:0] handler_draining,
    input logic [        H-1:0] handler_attached,
    input logic                 age_op_valid,
    input logic                 age_op_take,
    input logic [$clog2(H)-1:0] age_op_handler,
    input logic                 age_result_valid,
    input logic [$clog2(H)-1:0] age_result_handler,
    input logic [$clog2(H)-1:0] flush_owner,
    input logic                 flush_find_valid,
    input logic                 flush_insert_valid,
    input logic                 mem_rd_valid,
    input logic                 mem_rd_ready,
    input logic [         39:0] mem_rd_addr,
    input logic [          7:0] mem_rd_len,
    input logic [          5:0] mem_rd_tag,
    input logic                 mem_rdat_valid,
    input logic [          5:0] mem_rdat_tag,
    input logic                 mem_rdat_last,
    input logic                 mem_wr_valid,
    input logic                 mem_wr_ready,
    input logic [          5:0] mem_wr_tag,
    input logic                 mem_wdat_valid,
    input logic                 mem_wdat_ready,
    input logic                 mem_wdat_last,
    input logic                 mem_b_valid,
    input logic [          5:0] mem_b_tag,
    input logic [         39:0] ctx_base,
    input logic [         39:0] stash_base,
    input logic [         24:0] table_size,
    input logic                 visit_take,
    input logic                 flush_alloc_take,
    input logic                 sweep_done,
    input logic                 pev_alloc_valid,
    input logic                 pev_room
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  localparam logic [5:0] PhWait = 6'd1;
  localparam logic [5:0] PhFlushFind = 6'd20;
  localparam logic [5:0] PhFlushInsert = 6'd21;

  // Owners, and a check of every new owner against the others
  logic [H-1:0] owner;
  logic [H-1:0] owner_before;
  logic [H-1:0] shared_with_new;
  logic [H-1:0] third_bucket_held;

  function automatic logic share(input logic [$clog2(H)-1:0] i, input logic [$clog2(H)-1:0] j);
    return bucket_a[i] == bucket_a[j] || bucket_a[i] == bucket_b[j] ||
        bucket_b[i] == bucket_a[j] || bucket_b[i] == bucket_b[j];
  endfunction

  always_comb begin
    for (int i = 0; i < H; i++) owner[i] = active[i] && !released[i] && phase[i] != PhWait;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) owner_before <= '0;
    else owner_before <= owner;
  end

  always_comb begin
    shared_with_new   = '0;
    third_bucket_held = '0;
    if ((owner & ~owner_before) != '0) begin
      for (int i = 0; i < H; i++) begin
        if (owner[i] && !owner_before[i]) begin
          for (int j = 0; j < H; j++) begin
            if (j != i && owner[j] && share($clog2(H)'(i), $clog2(H)'(j)))
              shared_with_new[i] = 1'b1;
          end
        end
      end
    end
    if (reloc_claim) begin
      for (int i = 0; i < H; i++) begin
        if (owner[i] && 6'(i) != reloc_owner &&
            (bucket_a[i] == reloc_bucket || bucket_b[i] == reloc_bucket)) begin
          third_bucket_held[i] = 1'b1;
        end
      end
    end
  end

  a_fml_one_owner :
  assert property (shared_with_new == '0);
  a_fml_third_bucket :
  assert property (third_bucket_held == '0);

  // Reads in flight, at most two a tag, answered in order within the tag
  logic [1:0] rd_count[64];
  logic [39:0] rd_addr[64][2];
  logic [7:0] rd_len[64][2];
  logic [7:0] rd_beat[64];
  logic rd_take;
  logic rdat_last_expected;
  logic context_read;
  logic context_twice;

  assign rd_take = mem_rd_valid && mem_rd_ready;
  assign rdat_last_expected = rd_beat[mem_rdat_tag] == rd_len[mem_rdat_tag][0];

  function automatic logic is_context(input logic [39:0] addr);
    return (addr >= ctx_base && addr < ctx_base + {8'd0, table_size, 7'd0}) ||
        (addr >= stash_base && addr < stash_base + 40'(STASH * 128));
  endfunction

  always_comb begin
    context_read  = is_context(mem_rd_addr);
    context_twice = 1'b0;
    if (rd_take && context_read) begin
      for (int t = 0; t < 64; t++) begin
        for (int k = 0; k < 2; k++) begin
          if (rd_count[t] > 2'(k) && is_context(
                  rd_addr[t][k]
              ) && rd_addr[t][k] == mem_rd_addr &&
                  !(mem_rdat_valid && mem_rdat_last && mem_rdat_tag == 6'(t) && k == 0)) begin
            context_twice = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < 64; t++) begin
        rd_count[t] <= '0;
        rd_beat[t]  <= '0;
      end
    end else begin
      if (mem_rdat_valid) begin
        if (mem_rdat_last) begin
          rd_beat[mem_rdat_tag] <= '0;
          rd_addr[mem_rdat_tag][0] <= rd_addr[mem_rdat_tag][1];
          rd_len[mem_rdat_tag][0] <= rd_len[mem_rdat_tag][1];
        end else begin
          rd_beat[mem_rdat_tag] <= rd_beat[mem_rdat_tag] + 8'd1;
        end
      end
      if (rd_take) begin
        if (rd_count[mem_rd_tag] == 2'd0 || (rd_count[mem_rd_tag] == 2'd1 && mem_rdat_valid &&
                                             mem_rdat_last && mem_rdat_tag == mem_rd_tag)) begin
          rd_addr[mem_rd_tag][0] <= mem_rd_addr;
          rd_len[mem_rd_tag][0]  <= mem_rd_len;
        end else begin
          rd_addr[mem_rd_tag][1] <= mem_rd_addr;
          rd_len[mem_rd_tag][1]  <= mem_rd_len;
        end
      end
      for (int t = 0; t < 64; t++) begin
        rd_count[t] <= rd_count[t] + 2'(rd_take && mem_rd_tag == 6'(t)) -
            2'(mem_rdat_valid && mem_rdat_last && mem_rdat_tag == 6'(t));
      end
    end
  end

  a_fml_one_context_read :
  assert property (!context_twice);
  a_fml_read_room :
  assert property (rd_take |-> rd_count[mem_rd_tag] != 2'd2 ||
                   (mem_rdat_valid && mem_rdat_last && mem_rdat_tag == mem_rd_tag));
  a_fml_rdat_asked :
  assert property (mem_rdat_valid |-> rd_count[mem_rdat_tag] != 2'd0 &&
                   mem_rdat_last == rdat_last_expected);

  // Writes: a B response only for a tag with a write whose data has been sent. The directory
  // sweep sends all its writes on tag 0, so the counts are wide.
  logic [23:0] wr_count[64];
  logic [23:0] wr_data_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < 64; t++) wr_count[t] <= '0;
      wr_data_done <= '0;
    end else begin
      for (int t = 0; t < 64; t++) begin
        wr_count[t] <= wr_count[t] + 24'(mem_wr_valid && mem_wr_ready && mem_wr_tag == 6'(t)) -
            24'(mem_b_valid && mem_b_tag == 6'(t));
      end
      wr_data_done <= wr_data_done + 24'(mem_wdat_valid && mem_wdat_ready && mem_wdat_last) -
          24'(mem_b_valid);
    end
  end

  a_fml_b_asked :
  assert property (mem_b_valid |-> wr_count[mem_b_tag] != '0 && wr_data_done != '0);

  // AGE operations: one result for each operation taken. A FLUSH result finds its handler
  // in the matching phase.
  logic [H-1:0] age_out;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_out <= '0;
    end else begin
      if (age_result_valid) age_out[age_result_handler] <= 1'b0;
      if (age_op_valid && age_op_take) age_out[age_op_handler] <= 1'b1;
    end
  end

  a_fml_flush_find :
  assert property (flush_find_valid |-> active[flush_owner] && phase[flush_owner] == PhFlushFind);
  a_fml_flush_insert :
  assert property (flush_insert_valid |-> active[flush_owner] && phase[flush_owner] == PhFlushInsert);
  a_fml_age_take :
  assert property (age_op_take |-> age_op_valid);
  a_fml_age_result :
  assert property (age_result_valid |-> age_out[age_result_handler]);

  // Rules of the lookup pipeline
  a_fml_alloc_free :
  assert property (alloc_valid |-> !active[alloc_handler]);
  a_fml_drain_alloc_free :
  assert property (drain_alloc_valid |-> !active[drain_handler]);
  a_fml_drain_hold :
  assert property (drain_hold_valid |-> handler_replay[drain_handler] && !handler_fail[drain_handler] &&
                   handler_attached[drain_handler]);
  a_fml_drain_release :
  assert property (drain_release_valid |-> handler_draining[drain_handler]);
  a_fml_release_done :
  assert property (release_valid |-> handler_done[release_handler] && active[release_handler]);
  a_fml_slot_ready :
  assert property (slot_ready_valid |-> active[slot_ready_handler]);
  a_fml_after_sweep :
  assert property (alloc_valid || drain_alloc_valid || visit_take || flush_alloc_take |-> sweep_done);
  a_fml_pev_room :
  assert property (pev_alloc_valid |-> pev_room);
  a_fml_one_decision :
  assert property ($onehot0(
      {
        alloc_valid,
        drain_alloc_valid,
        drain_hold_valid,
        drain_release_valid,
        flush_find_valid,
        flush_insert_valid,
        age_result_valid,
        inv_done_valid
      }
  ));

endmodule

bind mw_flw_miss mw_formal_flw_miss_chk #(
    .H    (HANDLERS),
    .STASH(STASH_ENTRIES)
) u_formal_flw_miss_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .active             (active),
    .released           (released),
    .phase              (phase),
    .bucket_a           (bucket_a),
    .bucket_b           (bucket_b),
    .reloc_claim        (reloc_claim),
    .reloc_owner        (6'(reloc_owner)),
    .reloc_bucket       (reloc_bucket),
    .alloc_valid        (alloc_valid),
    .alloc_handler      (alloc_handler),
    .drain_alloc_valid  (drain_alloc_valid),
    .drain_hold_valid   (drain_hold_valid),
    .drain_release_valid(drain_release_valid),
    .drain_handler      (drain_handler),
    .release_valid      (release_valid),
    .release_handler    (release_handler),
    .inv_done_valid     (inv_done_valid),
    .slot_ready_valid   (slot_ready_valid),
    .slot_ready_handler (slot_ready_handler),
    .handler_done       (handler_done),
    .handler_replay     (handler_replay),
    .handler_fail       (handler_fail),
    .handler_draining   (handler_draining),
    .handler_attached   (handler_attached),
    .age_op_valid       (age_op_valid),
    .age_op_take        (age_op_take),
    .age_op_handler     (age_op_handler),
    .age_result_valid   (age_result_valid),
    .age_result_handler (age_result_handler),
    .flush_owner        (flush_owner),
    .flush_find_valid   (flush_find_valid),
    .flush_insert_valid (flush_insert_valid),
    .mem_rd_valid       (mem_rd_valid),
    .mem_rd_ready       (mem_rd_ready),
    .mem_rd_addr        (mem_rd_addr),
    .mem_rd_len         (mem_rd_len),
    .mem_rd_tag         (mem_rd_tag),
    .mem_rdat_valid     (mem_rdat_valid),
    .mem_rdat_tag       (mem_rdat_tag),
    .mem_rdat_last      (mem_rdat_last),
    .mem_wr_valid       (mem_wr_valid),
    .mem_wr_ready       (mem_wr_ready),
    .mem_wr_tag         (mem_wr_tag),
    .mem_wdat_valid     (mem_wdat_valid),
    .mem_wdat_ready     (mem_wdat_ready),
    .mem_wdat_last      (mem_wdat_last),
    .mem_b_valid        (mem_b_valid),
    .mem_b_tag          (mem_b_tag),
    .ctx_base           (ctx_base),
    .stash_base         (stash_base),
    .table_size         (table_size),
    .visit_take         (visit_take),
    .flush_alloc_take   (flush_alloc_take),
    .sweep_done         (sweep_done),
    .pev_alloc_valid    (pev_alloc_valid),
    .pev_room           (pev_room)
);

// Formal property of the park buffer, as concurrent SVA: every list replays its packets in
// the order they were appended, each with the START and END words written for it. The head
// of the wait list may be appended to a handler's list before it leaves the wait list.
module mw_formal_flw_park_chk #(
    parameter int L   = 65,
    parameter int P   = 256,
    parameter int L_W = 7,
    parameter int P_W = 8
) (
    input logic           clk,
    input logic           rst_n,
    input logic           append_valid,
    input logic [L_W-1:0] append_handler,
    input logic [P_W-1:0] append_entry,
    input logic [   12:0] append_slot,
    input logic [   63:0] append_data,
    input logic           end_valid,
    input logic [P_W-1:0] end_entry,
    input logic [   63:0] end_data,
    input logic           retry_done,
    input logic           retry_stay,
    input logic           retry_keep,
    input logic           replay_valid,
    input logic           replay_ready,
    input logic           replay_end,
    input logic           replay_pop,
    input logic           replay_wait,
    input logic [L_W-1:0] replay_handler,
    input logic [P_W-1:0] replay_entry,
    input logic [   12:0] replay_slot,
    input logic [   63:0] replay_data
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic [P_W-1:0] queue[L][P];
  logic [P_W-1:0] queue_head[L];
  logic [P_W:0] queue_count[L];
  logic [12:0] start_slot[P];
  logic [63:0] start_data[P];
  logic [63:0] end_word[P];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int l = 0; l < L; l++) begin
        queue_head[l]  <= '0;
        queue_count[l] <= '0;
      end
    end else begin
      if (replay_pop) begin
        queue_head[replay_handler] <= queue_head[replay_handler] + 1'b1;
      end
      if (append_valid) begin
        queue[append_handler][P_W'(queue_head[append_handler] + queue_count[append_handler][P_W-1:0])] <=
            append_entry;
      end
      for (int l = 0; l < L; l++) begin
        queue_count[l] <= queue_count[l] + (P_W + 1)'(append_valid && append_handler == L_W'(l)) -
            (P_W + 1)'(replay_pop && replay_handler == L_W'(l));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (append_valid) begin
      start_slot[append_entry] <= append_slot;
      start_data[append_entry] <= append_data;
    end
    if (end_valid) end_word[end_entry] <= end_data;
  end

  logic [P_W-1:0] head_entry;
  assign head_entry = queue[replay_handler][queue_head[replay_handler]];

  a_fml_replay_head :
  assert property (replay_valid |-> queue_count[replay_handler] != '0 && replay_entry == head_entry);
  a_fml_replay_start :
  assert property (replay_valid && !replay_end |-> replay_slot == start_slot[replay_entry] &&
                   replay_data == start_data[replay_entry]);
  a_fml_replay_end :
  assert property (replay_valid && replay_end |-> replay_data == end_word[replay_entry]);
  a_fml_pop_end :
  assert property (replay_pop |-> replay_valid && replay_end);

  // Rules of the lookup that the proof assumes: an END once after its START, a moved entry's
  // END only after it has left the wait list, and one decision for each replayed wait head
  logic [P-1:0] end_due;
  logic [P-1:0] moved;
  logic deciding;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_due <= '0;
      moved <= '0;
      deciding <= 1'b0;
    end else begin
      if (end_valid) end_due[end_entry] <= 1'b0;
      if (append_valid) end_due[append_entry] <= 1'b1;
      if (replay_valid && !replay_end && replay_ready && replay_wait) deciding <= 1'b1;
      if (retry_done) deciding <= 1'b0;
      if (retry_done && retry_keep) moved[replay_entry] <= 1'b1;
      if (replay_pop && replay_wait) moved[replay_entry] <= 1'b0;
    end
  end

  a_fml_end_once :
  assert property (end_valid |-> end_due[end_entry] && !moved[end_entry] &&
                   !(append_valid && append_entry == end_entry));
  a_fml_decide_once :
  assert property (retry_done |-> deciding && !(retry_keep && retry_stay));
  a_fml_moved_to_list :
  assert property (append_valid && moved[append_entry] |-> append_handler != L_W'(L - 1));

endmodule

bind mw_flw_park mw_formal_flw_park_chk #(
    .L  (L),
    .P  (P),
    .L_W(L_W),
    .P_W(P_W)
) u_formal_flw_park_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .append_valid  (append_valid),
    .append_handler(append_handler),
    .append_entry  (append_entry),
    .append_slot   (append_slot),
    .append_data   (append_data[63:0]),
    .end_valid     (end_valid),
    .end_entry     (end_entry),
    .end_data      (end_data),
    .retry_done    (retry_done),
    .retry_stay    (retry_stay),
    .retry_keep    (retry_keep),
    .replay_valid  (replay_valid),
    .replay_ready  (replay_ready),
    .replay_end    (replay_end),
    .replay_pop    (replay_pop),
    .replay_wait   (replay_wait),
    .replay_handler(replay_handler),
    .replay_entry  (replay_entry),
    .replay_slot   (replay_slot),
    .replay_data   (replay_data[63:0])
);

// INVALIDATE operations of the pipeline entry: a result only for an operation taken, which is
// taken only while its handler asks, and none left in flight when the handler is freed
module mw_formal_flw_inv_chk #(
    parameter int H = 64
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 take,
    input logic [$clog2(H)-1:0] take_handler,
    input logic [        H-1:0] handler_inv_req,
    input logic                 done_valid,
    input logic [$clog2(H)-1:0] done_handler,
    input logic                 release_valid,
    input logic [$clog2(H)-1:0] release_handler
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic [1:0] inv_out[H];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int h = 0; h < H; h++) inv_out[h] <= '0;
    end else begin
      for (int h = 0; h < H; h++) begin
        inv_out[h] <= inv_out[h] + 2'(take && take_handler == $clog2(H)'(h)) -
            2'(done_valid && done_handler == $clog2(H)'(h));
      end
    end
  end

  a_fml_inv_take :
  assert property (take |-> handler_inv_req[take_handler] && inv_out[take_handler] != 2'd3);
  a_fml_inv_done :
  assert property (done_valid |-> inv_out[done_handler] != '0);
  a_fml_inv_release :
  assert property (release_valid |-> inv_out[release_handler] == '0);

endmodule

bind mw_flw mw_formal_flw_inv_chk #(
    .H(HANDLERS)
) u_formal_flw_inv_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .take           (accept && take_inv),
    .take_handler   (inv_handler),
    .handler_inv_req(handler_inv_req),
    .done_valid     (inv_done_valid),
    .done_handler   (inv_done_handler),
    .release_valid  (release_valid),
    .release_handler(release_handler)
);
