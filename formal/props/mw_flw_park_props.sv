// Proof harness of the park buffer: every list replays its packets in arrival order
//
// One packet chosen at random carries a mark in its START and END words, and every other
// packet carries none. We count the packets ahead of it in its list and check that the list
// replays exactly that many before it, then the marked one with its own END. The head of the
// wait list may be moved to a handler's list, and the mark moves with it. The lookup is
// played by rules: a START parks only in an entry taken from the free list or moved off the
// wait list, an END is written once after its START, and each replayed wait-list head gets
// one decision.
module mw_flw_park_props #(
    parameter integer HANDLERS = 2,
    parameter integer PARK_ENTRIES = 2
) (
    input wire clk,
    input wire rst_n,
    input wire free_pop,
    input wire append_valid,
    input wire [$clog2(HANDLERS+1)-1:0] append_handler,
    input wire [$clog2(PARK_ENTRIES)-1:0] append_entry,
    input wire end_valid,
    input wire [$clog2(PARK_ENTRIES)-1:0] end_entry,
    input wire [HANDLERS-1:0] handler_replay,
    input wire wait_ready,
    input wire retry_done,
    input wire retry_stay,
    input wire retry_keep,
    input wire replay_ready,
    input wire follow
);

  localparam integer H = HANDLERS;
  localparam integer L = HANDLERS + 1;
  localparam integer L_W = $clog2(HANDLERS + 1);
  localparam integer P = PARK_ENTRIES;
  localparam integer P_W = $clog2(PARK_ENTRIES);
  localparam [L_W-1:0] WAIT_LIST = H[L_W-1:0];

  wire init_done;
  wire free_valid;
  wire [P_W-1:0] free_entry;
  wire [P_W:0] free_count;
  wire [H-1:0] list_empty;
  wire replay_valid;
  wire replay_end;
  wire [L_W-1:0] replay_handler;
  wire replay_wait;
  wire [P_W-1:0] replay_entry;
  wire [1023:0] replay_data;
  wire append_mark;
  wire end_mark;

  mw_flw_park #(
      .HANDLERS    (HANDLERS),
      .PARK_ENTRIES(PARK_ENTRIES)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done     (init_done),
      .free_valid    (free_valid),
      .free_entry    (free_entry),
      .free_pop      (free_pop),
      .free_count    (free_count),
      .append_valid  (append_valid),
      .append_handler(append_handler),
      .append_entry  (append_entry),
      .append_slot   (13'd0),
      .append_data   ({1023'd0, append_mark}),
      .end_valid     (end_valid),
      .end_entry     (end_entry),
      .end_data      ({63'd0, end_mark}),
      .handler_replay(handler_replay),
      .wait_ready    (wait_ready),
      .list_empty    (list_empty),
      .retry_done    (retry_done),
      .retry_stay    (retry_stay),
      .retry_keep    (retry_keep),
      .replay_valid  (replay_valid),
      .replay_ready  (replay_ready),
      .replay_end    (replay_end),
      .replay_handler(replay_handler),
      .replay_wait   (replay_wait),
      .replay_entry  (replay_entry),
      .replay_slot   (),
      .replay_data   (replay_data)
  );

  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @* if (!started) assume (!rst_n);

  // ---------------------------------------------------------------------------
  // Entries held by the lookup, and the ENDs still to come
  reg [P-1:0] held;
  reg [P-1:0] moved;
  reg [P-1:0] end_due;
  reg [P_W:0] list_count[0:L-1];
  reg deciding;
  wire start_taken = replay_valid && !replay_end && replay_ready;
  wire pop = replay_valid && replay_end && replay_ready;
  wire pop_wait = pop && replay_wait;
  integer l;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= {P{1'b0}};
      moved <= {P{1'b0}};
      end_due <= {P{1'b0}};
      deciding <= 1'b0;
      for (l = 0; l < L; l = l + 1) list_count[l] <= {(P_W + 1) {1'b0}};
    end else begin
      if (start_taken && replay_wait) deciding <= 1'b1;
      if (retry_done) deciding <= 1'b0;
      if (free_pop) held[free_entry] <= 1'b1;
      if (retry_done && retry_keep) begin
        held[replay_entry]  <= 1'b1;
        moved[replay_entry] <= 1'b1;
      end
      if (pop_wait) moved[replay_entry] <= 1'b0;
      if (end_valid) end_due[end_entry] <= 1'b0;
      if (append_valid) begin
        held[append_entry] <= 1'b0;
        end_due[append_entry] <= 1'b1;
      end
      for (l = 0; l < L; l = l + 1) begin
        list_count[l] <= list_count[l] + (append_valid && append_handler == l) -
            (pop && replay_handler == l);
      end
    end
  end

  always @* begin
    if (free_pop) assume (free_valid && init_done);
    if (append_valid) begin
      assume (held[append_entry] && append_handler <= WAIT_LIST);
      if (moved[append_entry]) assume (append_handler != WAIT_LIST);
    end
    if (end_valid) assume (end_due[end_entry] && !moved[end_entry]);
    if (end_valid && append_valid) assume (end_entry != append_entry);
    if (retry_done) assume (deciding);
    if (retry_keep) assume (!retry_stay);
  end

  // ---------------------------------------------------------------------------
  // The marked packet: packets ahead of it on the wait list and on a handler's list
  reg chosen;
  reg [P_W-1:0] marked_entry;
  reg on_wait;
  reg [P_W:0] ahead_wait;
  reg on_list;
  reg [L_W-1:0] marked_list;
  reg [P_W:0] ahead_list;
  reg start_mark;

  wire marked_live = chosen && (on_wait || on_list || held[marked_entry]);
  wire pick = append_valid && follow && !chosen && !moved[append_entry];
  assign append_mark = pick || (append_valid && marked_live && append_entry == marked_entry);
  assign end_mark = marked_live && end_entry == marked_entry;

  // Packets ahead of a new tail, counting a pop from the same list in this cycle
  function automatic [P_W:0] ahead_of(input [L_W-1:0] list);
    ahead_of = list_count[list] - (pop && replay_handler == list);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chosen <= 1'b0;
      marked_entry <= {P_W{1'b0}};
      on_wait <= 1'b0;
      ahead_wait <= {(P_W + 1) {1'b0}};
      on_list <= 1'b0;
      marked_list <= {L_W{1'b0}};
      ahead_list <= {(P_W + 1) {1'b0}};
      start_mark <= 1'b0;
    end else begin
      if (start_taken) start_mark <= replay_data[0];
      if (pop && replay_wait && on_wait) begin
        if (ahead_wait == 0) on_wait <= 1'b0;
        else ahead_wait <= ahead_wait - 1'b1;
      end
      if (pop && !replay_wait && on_list && replay_handler == marked_list) begin
        if (ahead_list == 0) on_list <= 1'b0;
        else ahead_list <= ahead_list - 1'b1;
      end
      if (pick) begin
        chosen <= 1'b1;
        marked_entry <= append_entry;
      end
      if (append_mark && append_handler == WAIT_LIST) begin
        on_wait <= 1'b1;
        ahead_wait <= ahead_of(WAIT_LIST);
      end
      if (append_mark && append_handler != WAIT_LIST) begin
        on_list <= 1'b1;
        marked_list <= append_handler;
        ahead_list <= ahead_of(append_handler);
      end
    end
  end

  // The head of the marked packet's list is the marked packet exactly when nothing is ahead
  wire at_head = (replay_wait && on_wait && ahead_wait == 0) ||
      (!replay_wait && on_list && replay_handler == marked_list && ahead_list == 0);

  always @* begin
    if (started && rst_n) begin
      if (replay_valid && !replay_end) assert (replay_data[0] == at_head);
      if (replay_valid && replay_end) assert (replay_data[0] == start_mark);
      if (replay_valid && replay_end && at_head) assert (replay_entry == marked_entry);
    end
  end

endmodule
