// Bound checkers of mw_flw: stream rules, DRAM client handshakes, fetch and park ordering

// One file holds the checkers of the unit and its sub-modules.
/* verilator lint_off DECLFILENAME */
// The checkers' disable iff samples rst_n on the clock, while the design resets asynchronously.
/* verilator lint_off SYNCASYNCNET */

module mw_flw_chk #(
    parameter int HANDLERS = 64
) (
    input logic        clk,
    input logic        rst_n,
    input logic        init_done,
    input logic        up_valid,
    input logic        up_ready,
    input logic [ 2:0] up_type,
    input logic        dn_valid,
    input logic        dn_ready,
    input logic [ 2:0] dn_type,
    input logic [12:0] dn_slot,
    input logic [23:0] dn_flow,
    input logic [ 7:0] dn_tag,
    input logic [ 2:0] dn_flw_stat,
    input logic        mem_rd_valid,
    input logic        mem_rd_ready,
    input logic [39:0] mem_rd_addr,
    input logic [ 7:0] mem_rd_len,
    input logic [ 5:0] mem_rd_tag,
    input logic        mem_rdat_valid,
    input logic        mem_rdat_free,
    input logic        mem_wr_valid,
    input logic        mem_wr_ready,
    input logic [39:0] mem_wr_addr,
    input logic [ 7:0] mem_wr_len,
    input logic [ 5:0] mem_wr_tag,
    input logic        mem_wdat_valid,
    input logic        mem_wdat_ready,
    input logic        mem_wdat_last,
    input logic        ev_valid,
    input logic        ev_ready,
    input logic        flush_valid,
    input logic        flush_ready,
    input logic [23:0] flush_flow,
    input logic        park_credit,
    input logic        wait_join,
    input logic        retry_stay,
    input logic        park_short,
    input logic        pass_unknown,
    input logic        drain_push,
    input logic        drain_room,
    input logic        drain_decided,
    input logic        drain_stale
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  localparam logic [2:0] RecStart = 3'd0;
  localparam logic [2:0] RecEnd = 3'd1;
  localparam logic [2:0] RecFill = 3'd2;
  localparam logic [2:0] RecEvict = 3'd3;
  localparam logic [2:0] RecFlush = 3'd4;
  localparam logic [2:0] FlwNone = 3'd5;

  // Nothing is taken before the init sweep is done
  a_up_closed :
  assert property (!init_done |-> !up_ready);
  a_park_closed :
  assert property (!init_done |-> !park_credit);

  // Offered beats are held until taken
  a_dn_hold :
  assert property (dn_valid && !dn_ready |=> dn_valid && $stable(
      dn_type
  ) && $stable(
      dn_slot
  ) && $stable(
      dn_flow
  ) && $stable(
      dn_tag
  ));
  a_rd_hold :
  assert property (mem_rd_valid && !mem_rd_ready |=> mem_rd_valid && $stable(
      mem_rd_addr
  ) && $stable(
      mem_rd_len
  ) && $stable(
      mem_rd_tag
  ));
  a_wr_hold :
  assert property (mem_wr_valid && !mem_wr_ready |=> mem_wr_valid && $stable(
      mem_wr_addr
  ) && $stable(
      mem_wr_len
  ) && $stable(
      mem_wr_tag
  ));
  a_wdat_hold :
  assert property (mem_wdat_valid && !mem_wdat_ready |=> mem_wdat_valid && $stable(mem_wdat_last));

  // One credit back per read beat taken
  a_rdat_free :
  assert property (mem_rdat_free == $past(mem_rdat_valid));

  // Reads never cross into another line group than asked for
  a_rd_len :
  assert property (mem_rd_valid |-> mem_rd_len <= 8'd3);
  a_wr_len :
  assert property (mem_wr_valid |-> mem_wr_len <= 8'd1);

  // Packet-serial output: tokens only between packets, FILL tags name a handler
  logic dn_open;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dn_open <= 1'b0;
    end else if (dn_valid && dn_ready) begin
      if (dn_type == RecStart) dn_open <= 1'b1;
      else if (dn_type == RecEnd) dn_open <= 1'b0;
    end
  end

  a_dn_serial_start :
  assert property (dn_valid && dn_open |-> dn_type == RecEnd);
  a_dn_serial_end :
  assert property (dn_valid && !dn_open |-> dn_type != RecEnd);
  a_dn_type :
  assert property (dn_valid |-> dn_type <= RecFlush);
  a_fill_tag :
  assert property (dn_valid && dn_type == RecFill |-> dn_tag < 8'(HANDLERS));
  a_none_no_slot :
  assert property (dn_valid && dn_type == RecStart && dn_flw_stat == FlwNone |-> dn_slot == 13'd0);

  logic up_open;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up_open <= 1'b0;
    end else if (up_valid && up_ready) begin
      up_open <= (up_type == RecStart);
    end
  end

  // A new MAC START always finds a free park entry, by mw_prs's park credit
  a_park_entry :
  assert property (!park_short);
  c_wait_join :
  cover property (wait_join);

  // Every DRAIN_PASS matches a START counted in flight
  a_pass_known :
  assert property (!pass_unknown);

  // DRAIN_MARK and DRAIN_END are never lost, and each names a flow that is cached and, for
  // an end, draining
  a_drain_room :
  assert property (drain_push |-> drain_room);
  a_drain_known :
  assert property (drain_decided |-> !drain_stale);
  c_drain :
  cover property (drain_decided);
  c_retry_stay :
  cover property (retry_stay);

  // Counts reported at the end of a run, since cover counts need a coverage build
  int unsigned joins;
  int unsigned stays;
  int unsigned evictions;
  always_ff @(posedge clk) begin
    if (rst_n && wait_join) joins <= joins + 1;
    if (rst_n && retry_stay) stays <= stays + 1;
    if (rst_n && dn_valid && dn_ready && dn_type == RecEvict) evictions <= evictions + 1;
  end
  final
    $display(
        "  mw_flw_chk: %0d STARTs on the wait list, %0d lookups left at its head, %0d EVICTs",
        joins,
        stays,
        evictions
    );

  // Upstream is packet-serial too
  a_up_serial :
  assert property (up_valid && up_open |-> up_type == RecEnd);

  // One FLUSH request in service at a time, answered by exactly one FLUSH record of its flow
  logic flush_busy;
  logic [23:0] flush_index;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_busy  <= 1'b0;
      flush_index <= 24'd0;
    end else begin
      if (dn_valid && dn_ready && dn_type == RecFlush) flush_busy <= 1'b0;
      if (flush_valid && flush_ready) begin
        flush_busy  <= 1'b1;
        flush_index <= flush_flow;
      end
    end
  end

  a_flush_one :
  assert property (flush_valid && flush_ready |-> !flush_busy);
  a_flush_closed :
  assert property (!init_done |-> !flush_ready);
  a_flush_answer :
  assert property (dn_valid && dn_type == RecFlush |-> flush_busy && dn_flow == flush_index);
  a_flush_between :
  assert property (dn_valid && dn_type == RecFlush |-> !dn_open);

  // A request still in service when the run ends was never answered
  final if (flush_busy) $error("mw_flw_chk: FLUSH request of flow %0d never answered", flush_index);

  c_evict :
  cover property (dn_valid && dn_ready && dn_type == RecEvict);
  c_fill :
  cover property (dn_valid && dn_ready && dn_type == RecFill);
  c_ev :
  cover property (ev_valid && ev_ready);

endmodule

// Miss handlers: one context fetch per flow, and none while its write-back is pending
module mw_flw_miss_chk #(
    parameter int H = 8,
    parameter int E = 8,
    parameter int IX_W = 24
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [        H-1:0] active,
    input logic [          5:0] phase            [H],
    input logic [     IX_W-1:0] flow_index       [H],
    input logic [        E-1:0] pev_valid,
    input logic [     IX_W-1:0] pev_flow         [E],
    input logic                 fill_valid,
    input logic                 fill_ready,
    input logic [        H-1:0] wait_for         [H],
    input logic [        H-1:0] slot_ready,
    input logic [        H-1:0] dir_write_out,
    input logic                 rdat_valid,
    input logic [          5:0] rdat_tag,
    input logic                 visit_take,
    input logic [        H-1:0] visit_wait,
    input logic [        H-1:0] moving,
    input logic [        H-1:0] released,
    input logic [     IX_W-3:0] bucket_a         [H],
    input logic [     IX_W-3:0] bucket_b         [H],
    input logic                 reloc_claim,
    input logic [          5:0] reloc_owner,
    input logic [     IX_W-3:0] reloc_bucket,
    input logic                 alloc_valid,
    input logic [$clog2(H)-1:0] alloc_handler,
    input logic                 drain_alloc_valid,
    input logic [$clog2(H)-1:0] drain_handler,
    input logic                 flush_alloc_req,
    input logic [     IX_W-1:0] flush_alloc_flow,
    input logic                 flush_alloc_take,
    input logic                 alloc_near
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  localparam logic [5:0] PhCtxWait = 6'd7;
  localparam logic [5:0] PhFill = 6'd13;

  logic [H-1:0] fetching;
  logic [H-1:0] filling;
  logic [H-1:0] filling_before;
  always_comb begin
    for (int i = 0; i < H; i++) begin
      fetching[i] = active[i] && (phase[i] == PhCtxWait);
      filling[i]  = active[i] && (phase[i] == PhFill);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) filling_before <= '0;
    else filling_before <= filling;
  end

  for (genvar i = 0; i < H; i++) begin : g_i
    for (genvar k = 0; k < H; k++) begin : g_k
      if (i < k) begin : g_pair
        a_one_fetch :
        assert property (!(fetching[i] && fetching[k] && flow_index[i] == flow_index[k]));
      end
    end
    for (genvar e = 0; e < E; e++) begin : g_e
      a_fetch_after_b :
      assert property (!(fetching[i] && pev_valid[e] && pev_flow[e] == flow_index[i]));
    end
    a_fill_phase :
    assert property (filling[i] && filling_before[i] |-> fill_valid);
  end

  a_fill_hold :
  assert property (fill_valid && !fill_ready |=> fill_valid);

  // The decision register applies a handler that nobody has taken since the decision, and
  // one handler is taken a cycle at most
  a_alloc_free :
  assert property (alloc_valid |-> !active[alloc_handler]);
  a_drain_alloc_free :
  assert property (drain_alloc_valid |-> !active[drain_handler]);
  a_one_take :
  assert property ($onehot0({alloc_valid, drain_alloc_valid, flush_alloc_take, visit_take}));
  a_take_apart :
  assert property ((flush_alloc_take || visit_take) |-> !alloc_near);

  // The FLUSH take reads its flow's place in the table from registers of the cycle before
  a_flush_hold :
  assert property (flush_alloc_req && !flush_alloc_take |=> flush_alloc_req);
  a_flush_flow_hold :
  assert property (flush_alloc_req && !flush_alloc_take |=> $stable(flush_alloc_flow));

  // An aging visit starts only on a bucket that no handler holds or waits for, and one stash
  // flow moves back at a time
  a_visit_free_bucket :
  assert property (visit_take |-> visit_wait == '0);
  a_one_move :
  assert property ($onehot0(moving));
  c_move :
  cover property (moving != '0);

  // While a relocation owns its third bucket, every other handler that names the bucket
  // came later and waits for the owner
  for (genvar i = 0; i < H; i++) begin : g_reloc
    a_third_bucket_owned :
    assert property (reloc_claim && active[i] && !released[i] && (i != 32'(reloc_owner)) &&
                     (bucket_a[i] == reloc_bucket || bucket_b[i] == reloc_bucket)
                     |-> wait_for[i][reloc_owner[$clog2(
        H
    )-1:0]]);
  end
  c_relocation :
  cover property (reloc_claim);

  // Every read beat finds its handler waiting for it
  localparam logic [5:0] PhDirB = 6'd3;
  localparam logic [5:0] PhDirWait = 6'd4;
  localparam logic [5:0] PhSetWait = 6'd10;
  localparam logic [5:0] PhRelocDirWait = 6'd34;
  logic [5:0] rdat_phase;
  assign rdat_phase = phase[rdat_tag[$clog2(H)-1:0]];
  a_rdat_expected :
  assert property (rdat_valid |-> {1'b0, rdat_tag} < 7'(H) && active[rdat_tag[$clog2(
      H
  )-1:0]] && (rdat_phase == PhDirB || rdat_phase == PhDirWait || rdat_phase == PhCtxWait ||
              rdat_phase == PhSetWait || rdat_phase == PhRelocDirWait));

  // A run that ends quietly leaves no handler allocated; report any that is
  final begin
    for (int i = 0; i < H; i++) begin
      if (active[i]) begin
        $display(
            "  mw_flw_miss_chk: handler %0d active, phase %0d, waits for %h, slot %0d, dir %0d", i,
            phase[i], wait_for[i], slot_ready[i], dir_write_out[i]);
      end
    end
  end

endmodule

// Park lists: every list replays its entries in the order they were appended. An entry
// leaves the wait list either freed or moved to a handler's list.
module mw_flw_park_chk #(
    parameter int H   = 8,
    parameter int P   = 16,
    parameter int L_W = 4,
    parameter int P_W = 4
) (
    input logic           clk,
    input logic           rst_n,
    input logic           append_valid,
    input logic [L_W-1:0] append_handler,
    input logic [P_W-1:0] append_entry,
    input logic           replay_pop,
    input logic [L_W-1:0] replay_handler,
    input logic [P_W-1:0] replay_entry,
    input logic           replay_keep,
    input logic [  P_W:0] free_count
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  localparam logic [L_W-1:0] WaitList = L_W'(H);

  int unsigned appended[H+1];
  int unsigned popped[H+1];
  int unsigned order[P];
  int unsigned waiting_order[P];
  logic [P-1:0] in_use;
  logic [P-1:0] on_wait;
  logic [P-1:0] moving;

  wire append_wait = append_valid && append_handler == WaitList;
  wire pop_wait = replay_pop && replay_handler == WaitList;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i <= H; i++) begin
        appended[i] <= 0;
        popped[i]   <= 0;
      end
      in_use  <= '0;
      on_wait <= '0;
      moving  <= '0;
    end else begin
      if (append_valid) begin
        appended[append_handler] <= appended[append_handler] + 1;
        in_use[append_entry] <= 1'b1;
        if (append_wait) on_wait[append_entry] <= 1'b1;
        else moving[append_entry] <= 1'b0;
      end
      if (replay_pop) begin
        popped[replay_handler] <= popped[replay_handler] + 1;
        if (!(pop_wait && replay_keep)) in_use[replay_entry] <= 1'b0;
        if (pop_wait) on_wait[replay_entry] <= 1'b0;
        if (pop_wait && replay_keep && !(append_valid && append_entry == replay_entry)) begin
          moving[replay_entry] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (append_valid && !append_wait) order[append_entry] <= appended[append_handler];
    if (append_wait) waiting_order[append_entry] <= appended[WaitList];
  end

  a_pop_in_order :
  assert property (replay_pop && !pop_wait |-> in_use[replay_entry] &&
                   order[replay_entry] == popped[replay_handler]);
  a_wait_pop_in_order :
  assert property (pop_wait |-> on_wait[replay_entry] && waiting_order[replay_entry] == popped[WaitList]);
  a_append_free :
  assert property (append_wait |-> !in_use[append_entry]);
  a_append_moved :
  assert property (append_valid && !append_wait |-> !in_use[append_entry] || on_wait[append_entry] ||
                   moving[append_entry]);
  a_free_count :
  assert property (free_count <= (P_W + 1)'(P));

endmodule

// Write side: every B response and every returned context is expected
module mw_flw_write_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        sweep_done,
    input logic        b_valid,
    input logic [ 5:0] b_tag,
    input logic [63:0] out_dir,
    input logic [63:0] out_wb,
    input logic        ev_valid,
    input logic        ev_ready,
    input logic        ev_known
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_b_expected :
  assert property (b_valid && sweep_done |-> out_dir[b_tag] || out_wb[b_tag]);
  a_ev_expected :
  assert property (ev_valid && ev_ready |-> ev_known);

endmodule

bind mw_flw mw_flw_chk #(
    .HANDLERS(HANDLERS)
) u_mw_flw_chk (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(init_done),
    .up_valid(up_valid),
    .up_ready(up_ready),
    .up_type(up_type),
    .dn_valid(dn_valid),
    .dn_ready(dn_ready),
    .dn_type(dn_type),
    .dn_slot(dn_slot),
    .dn_flow(dn_flow),
    .dn_tag(dn_tag),
    .dn_flw_stat(dn_data[714:712]),
    .mem_rd_valid(mem_rd_valid),
    .mem_rd_ready(mem_rd_ready),
    .mem_rd_addr(mem_rd_addr),
    .mem_rd_len(mem_rd_len),
    .mem_rd_tag(mem_rd_tag),
    .mem_rdat_valid(mem_rdat_valid),
    .mem_rdat_free(mem_rdat_free),
    .mem_wr_valid(mem_wr_valid),
    .mem_wr_ready(mem_wr_ready),
    .mem_wr_addr(mem_wr_addr),
    .mem_wr_len(mem_wr_len),
    .mem_wr_tag(mem_wr_tag),
    .mem_wdat_valid(mem_wdat_valid),
    .mem_wdat_ready(mem_wdat_ready),
    .mem_wdat_last(mem_wdat_last),
    .ev_valid(ev_valid),
    .ev_ready(ev_ready),
    .flush_valid(flush_valid),
    .flush_ready(flush_ready),
    .flush_flow(flush_flow),
    .park_credit(park_credit),
    .wait_join(s2_advance && s2_wait_join),
    .retry_stay(retry_done && s2_retry_stay),
    .park_short    (s2_valid && s2_op == 4'd0 && s2_lookup && !s2_data[ST_REINJ_LSB] && !park_free_valid),
    .pass_unknown(inflight_pass_unknown),
    .drain_push(drain_push),
    .drain_room(drain_room),
    .drain_decided(drain_decided),
    .drain_stale(drain_stale)
);

bind mw_flw_miss mw_flw_miss_chk #(
    .H   (HANDLERS),
    .E   (PENDING_EVICTS),
    .IX_W(REC_FLOW_W)
) u_mw_flw_miss_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .active           (active),
    .phase            (phase),
    .flow_index       (flow_index),
    .pev_valid        (u_write.pev_valid),
    .pev_flow         (u_write.pev_flow),
    .fill_valid       (fill_valid),
    .fill_ready       (fill_ready),
    .wait_for         (wait_for),
    .slot_ready       (slot_ready),
    .dir_write_out    (dir_write_out),
    .rdat_valid       (mem_rdat_valid),
    .rdat_tag         (mem_rdat_tag),
    .visit_take       (visit_take),
    .visit_wait       (alloc_wait),
    .moving           (moving),
    .released         (released),
    .bucket_a         (bucket_a),
    .bucket_b         (bucket_b),
    .reloc_claim      (reloc_claim),
    .reloc_owner      (6'(reloc_owner)),
    .reloc_bucket     (reloc_bucket),
    .alloc_valid      (alloc_valid),
    .alloc_handler    (alloc_handler),
    .drain_alloc_valid(drain_alloc_valid),
    .drain_handler    (drain_handler),
    .flush_alloc_req  (flush_alloc_req),
    .flush_alloc_flow (flush_alloc_flow),
    .flush_alloc_take (flush_alloc_take),
    .alloc_near       (alloc_near)
);

bind mw_flw_park mw_flw_park_chk #(
    .H  (HANDLERS),
    .P  (PARK_ENTRIES),
    .L_W(L_W),
    .P_W(P_W)
) u_mw_flw_park_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .append_valid  (append_valid),
    .append_handler(append_handler),
    .append_entry  (append_entry),
    .replay_pop    (replay_pop),
    .replay_handler(replay_handler),
    .replay_entry  (replay_entry),
    .replay_keep   (replay_wait && replay_keep),
    .free_count    (free_count)
);

bind mw_flw_write mw_flw_write_chk u_mw_flw_write_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .sweep_done(sweep_done),
    .b_valid   (mem_b_valid),
    .b_tag     (mem_b_tag),
    .out_dir   (out_dir),
    .out_wb    (out_wb),
    .ev_valid  (ev_valid),
    .ev_ready  (ev_ready),
    .ev_known  (ev_known)
);

// Drain marks: mw_tro keeps no more marks outstanding than the handlers held back for them,
// and so a mark never waits for a handler
module mw_flw_mark_chk #(
    parameter int H = 64,
    parameter int MARKS = 4
) (
    input logic         clk,
    input logic         rst_n,
    input logic         mark_push,
    input logic [  1:0] free_count,
    input logic         mark_decided,
    input logic         mark_stay,
    input logic [H-1:0] marked
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic [7:0] open_marks;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) open_marks <= 8'd0;
    else open_marks <= open_marks + 8'(mark_push) - 8'(free_count);
  end

  a_mark_free_known :
  assert property (8'(free_count) <= open_marks + 8'(mark_push));
  a_marks_bound :
  assert property (open_marks <= 8'(MARKS));
  a_marked_bound :
  assert property ($countones(marked) <= MARKS);
  a_mark_no_wait :
  assert property (mark_decided |-> !mark_stay);
  c_mark_free :
  cover property (free_count != 2'd0);

endmodule

bind mw_flw mw_flw_mark_chk #(
    .H    (HANDLERS),
    .MARKS(MARK_HANDLERS)
) u_mw_flw_mark_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .mark_push   (drain_push && drain_room && (drain_kind == DRAIN_MARK)),
    .free_count  (drain_free_count),
    .mark_decided(drain_decided && s2_new),
    .mark_stay   (drain_stay),
    .marked      (handler_marked)
);
