// Park buffer: parked packets in one linked list per miss handler and one wait list, replayed
// in order
//
// A parked START is written into a free entry and linked at the tail of its list, and its END
// is written into the same entry when it arrives. Once the handler allows it, the replay
// engine reads the list head and hands the START and then the END back to the lookup
// pipeline, and a head is taken only after its END has arrived. The head of the wait list is
// looked up again: its END follows only if the lookup let it go, and an entry that the
// lookup moved to a handler's list stays in use when it leaves the wait list.
module mw_flw_park (
    clk,
    rst_n,
    init_done,
    free_valid,
    free_entry,
    free_pop,
    free_count,
    append_valid,
    append_handler,
    append_entry,
    append_slot,
    append_data,
    end_valid,
    end_entry,
    end_data,
    handler_replay,
    wait_ready,
    list_empty,
    retry_done,
    retry_stay,
    retry_keep,
    replay_valid,
    replay_ready,
    replay_end,
    replay_handler,
    replay_wait,
    replay_entry,
    replay_slot,
    replay_data
);
  parameter integer HANDLERS = 64;
  parameter integer PARK_ENTRIES = 256;

  `include "mw_stream.vh"

  localparam integer H = HANDLERS;

  // Handler lists, then the wait list
  localparam integer L = HANDLERS + 1;
  localparam integer L_W = $clog2(HANDLERS + 1);
  localparam [L_W-1:0] WAIT_LIST = HANDLERS[L_W-1:0];
  localparam integer P = PARK_ENTRIES;
  localparam integer P_W = (PARK_ENTRIES > 1) ? $clog2(PARK_ENTRIES) : 1;
  localparam integer END_W = 64;
  localparam integer START_W = REC_DATA_W + REC_SLOT_W;
  localparam [P_W:0] P_COUNT = P[P_W:0];
  localparam [P_W:0] COUNT_ONE = 1;

  localparam [2:0] RP_IDLE = 3'd0;
  localparam [2:0] RP_READ = 3'd1;
  localparam [2:0] RP_START = 3'd2;
  localparam [2:0] RP_END = 3'd3;
  localparam [2:0] RP_DECIDE = 3'd4;

  input wire clk;
  input wire rst_n;
  output reg init_done;

  // Free entries
  output wire free_valid;
  output wire [P_W-1:0] free_entry;
  input wire free_pop;
  output wire [P_W:0] free_count;

  // Parked START and END
  input wire append_valid;
  input wire [L_W-1:0] append_handler;
  input wire [P_W-1:0] append_entry;
  input wire [REC_SLOT_W-1:0] append_slot;
  input wire [REC_DATA_W-1:0] append_data;
  input wire end_valid;
  input wire [P_W-1:0] end_entry;
  input wire [END_W-1:0] end_data;

  // Lists
  input wire [H-1:0] handler_replay;
  input wire wait_ready;
  output wire [H-1:0] list_empty;

  // Lookup of the wait list head: stays at the head, or leaves and keeps its entry if it
  // moved to a handler's list
  input wire retry_done;
  input wire retry_stay;
  input wire retry_keep;

  // Replayed records
  output wire replay_valid;
  input wire replay_ready;
  output wire replay_end;
  output reg [L_W-1:0] replay_handler;
  output wire replay_wait;
  output reg [P_W-1:0] replay_entry;
  output wire [REC_SLOT_W-1:0] replay_slot;
  output wire [REC_DATA_W-1:0] replay_data;


  reg [P_W-1:0] head[0:L-1];
  reg [P_W-1:0] tail[0:L-1];
  reg [P_W:0] count[0:L-1];
  reg [P-1:0] end_here;
  reg [L-1:0] head_end;
  wire [L-1:0] empty;

  genvar g;
  generate
    for (g = 0; g < L; g = g + 1) begin : g_empty
      assign empty[g] = (count[g] == {(P_W + 1) {1'b0}});
    end
  endgenerate

  assign list_empty = empty[H-1:0];

  // Free list, filled with every entry after reset
  reg [P_W:0] init_index;
  reg replay_pop;
  reg replay_keep;
  assign replay_wait = (replay_handler == WAIT_LIST);
  wire free_push = !init_done || (replay_pop && !(replay_wait && replay_keep));
  wire [P_W-1:0] free_push_entry = init_done ? replay_entry : init_index[P_W-1:0];
  wire free_room;

  mw_fifo_ram #(
      .WIDTH (P_W),
      .DEPTH (P),
      .ADDR_W(P_W),
      .CNT_W (P_W + 1)
  ) u_free (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(free_push),
      .wr_ready(free_room),
      .wr_data (free_push_entry),
      .rd_valid(free_valid),
      .rd_ready(free_pop),
      .rd_data (free_entry),
      .count   (free_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done  <= 1'b0;
      init_index <= {(P_W + 1) {1'b0}};
    end else if (!init_done && free_room) begin
      init_index <= init_index + COUNT_ONE;
      if (init_index == P_COUNT - COUNT_ONE) begin
        init_done <= 1'b1;
      end
    end
  end

  // Entry RAMs
  wire [START_W-1:0] start_word;
  wire [END_W-1:0] end_word;
  wire [P_W-1:0] next_word;
  reg [2:0] replay_state;
  wire [L-1:0] candidates = {wait_ready, handler_replay} & ~empty;
  wire [L-1:0] grant;
  wire pick_valid;
  wire [L_W-1:0] pick;

  // The one-hot grant selects the head and its END flag directly, because the index of the
  // pick and then end_here[head] were two multiplexers in a row on the read start
  reg [P_W-1:0] pick_head;
  integer i2;
  always @* begin
    pick_head = {P_W{1'b0}};
    for (i2 = 0; i2 < L; i2 = i2 + 1) begin
      pick_head = pick_head | (head[i2] & {P_W{grant[i2]}});
    end
  end
  wire pick_ready = |(grant & head_end);
  wire idle = (replay_state == RP_IDLE);
  wire read_start = idle && pick_valid && pick_ready;

  // While a list has another complete packet behind the one being sent, its START is read
  // when our START is taken and its END and next pointer when our END is taken, so a list
  // replays one packet every 2 cycles.
  reg [P_W-1:0] replay_next;
  reg replay_next_late;
  reg replay_more;
  wire [P_W-1:0] replay_next_entry = replay_next_late ? replay_next : next_word;
  wire start_taken = (replay_state == RP_START) && replay_ready;
  // A drain mark stops a handler's replay, and the burst must stop with it, or
  // the rest of the list reaches mw_tro and waits in its deferred queue
  wire list_replay = candidates[replay_handler];
  wire more_ready = (count[replay_handler] > COUNT_ONE) && end_here[replay_next_entry] &&
      !replay_wait && list_replay;
  wire read_more_start = start_taken && more_ready;
  wire read_more_end = (replay_state == RP_END) && replay_ready && replay_more;
  wire [P_W-1:0] read_addr = idle ? pick_head : replay_next_entry;
  wire append_linked = append_valid && (count[append_handler] != {(P_W + 1) {1'b0}}) &&
      !(replay_pop && (append_handler == replay_handler) &&
        (count[append_handler] == COUNT_ONE));

  mw_ram_1r1w #(
      .WIDTH (START_W),
      .DEPTH (P),
      .ADDR_W(P_W)
  ) u_start_ram (
      .clk    (clk),
      .rd_en  (read_start || read_more_start),
      .rd_addr(read_addr),
      .rd_data(start_word),
      .wr_en  (append_valid),
      .wr_addr(append_entry),
      .wr_data({append_slot, append_data})
  );

  mw_ram_1r1w #(
      .WIDTH (END_W),
      .DEPTH (P),
      .ADDR_W(P_W)
  ) u_end_ram (
      .clk    (clk),
      .rd_en  (read_start || read_more_end),
      .rd_addr(read_addr),
      .rd_data(end_word),
      .wr_en  (end_valid),
      .wr_addr(end_entry),
      .wr_data(end_data)
  );

  mw_ram_1r1w #(
      .WIDTH (P_W),
      .DEPTH (P),
      .ADDR_W(P_W)
  ) u_next_ram (
      .clk    (clk),
      .rd_en  (read_start || read_more_end),
      .rd_addr(read_addr),
      .rd_data(next_word),
      .wr_en  (append_linked),
      .wr_addr(tail[append_handler]),
      .wr_data(append_entry)
  );

  // Replay engine
  mw_arb_rr #(
      .N(L)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (candidates),
      .advance(read_start),
      .grant  (grant)
  );

  mw_ffs #(
      .N    (L),
      .IDX_W(L_W)
  ) u_pick (
      .vec  (grant),
      .found(pick_valid),
      .index(pick)
  );

  // An append behind the entry being replayed writes its next pointer after our read. The
  // entry may meanwhile be linked into a handler's list too, so the list must match.
  wire watch = !idle || read_start;
  wire [P_W-1:0] watch_entry = (idle || read_more_end) ? read_addr : replay_entry;
  wire [L_W-1:0] watch_list = idle ? pick : replay_handler;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_state <= RP_IDLE;
      replay_handler <= {L_W{1'b0}};
      replay_entry <= {P_W{1'b0}};
      replay_keep <= 1'b0;
      replay_next <= {P_W{1'b0}};
      replay_next_late <= 1'b0;
      replay_more <= 1'b0;
    end else begin
      case (replay_state)
        RP_IDLE: begin
          if (read_start) begin
            replay_state <= RP_READ;
            replay_handler <= pick;
            replay_entry <= pick_head;
            replay_next_late <= 1'b0;
          end
        end
        RP_READ: replay_state <= RP_START;
        RP_START: begin
          if (replay_ready) begin
            replay_state <= replay_wait ? RP_DECIDE : RP_END;
            replay_more  <= more_ready;
          end
        end
        RP_DECIDE: begin
          if (retry_done) begin
            replay_state <= retry_stay ? RP_IDLE : RP_END;
            replay_keep  <= retry_keep;
          end
        end
        default: begin
          if (replay_ready) begin
            if (replay_more) begin
              replay_state <= RP_START;
              replay_entry <= replay_next_entry;
              replay_next_late <= 1'b0;
            end else begin
              replay_state <= RP_IDLE;
            end
          end
        end
      endcase
      if (append_linked && (tail[append_handler] == watch_entry) && watch &&
          (append_handler == watch_list)) begin
        replay_next <= append_entry;
        replay_next_late <= 1'b1;
      end
    end
  end

  always @* begin
    replay_pop = (replay_state == RP_END) && replay_ready;
  end

  assign replay_valid = (replay_state == RP_START) || (replay_state == RP_END);
  assign replay_end = (replay_state == RP_END);
  assign replay_slot = start_word[START_W-1-:REC_SLOT_W];
  assign replay_data = (replay_state == RP_END) ? {{(REC_DATA_W - END_W) {1'b0}}, end_word} :
      start_word[REC_DATA_W-1:0];

  // List heads, tails and counts. head_end follows end_here[head] of every list.
  wire next_end = (end_here[replay_next_entry] || (end_valid && (end_entry == replay_next_entry))) &&
      !(append_valid && (append_entry == replay_next_entry));
  integer i1;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_here <= {P{1'b0}};
      head_end <= {L{1'b0}};
      for (i1 = 0; i1 < L; i1 = i1 + 1) begin
        head[i1]  <= {P_W{1'b0}};
        tail[i1]  <= {P_W{1'b0}};
        count[i1] <= {(P_W + 1) {1'b0}};
      end
    end else begin
      if (end_valid) begin
        end_here[end_entry] <= 1'b1;
      end
      if (append_valid) begin
        end_here[append_entry] <= 1'b0;
      end
      for (i1 = 0; i1 < L; i1 = i1 + 1) begin
        if (end_valid && (end_entry == head[i1])) begin
          head_end[i1] <= 1'b1;
        end
        if (append_valid && (append_entry == head[i1])) begin
          head_end[i1] <= 1'b0;
        end
        if (replay_pop && (replay_handler == i1[L_W-1:0])) begin
          head[i1] <= replay_next_entry;
          head_end[i1] <= next_end;
        end
        if (append_valid && (append_handler == i1[L_W-1:0])) begin
          if (!append_linked) begin
            head[i1] <= append_entry;
            head_end[i1] <= 1'b0;
          end
          tail[i1] <= append_entry;
        end
        if (append_valid && (append_handler == i1[L_W-1:0]) &&
            !(replay_pop && (replay_handler == i1[L_W-1:0]))) begin
          count[i1] <= count[i1] + COUNT_ONE;
        end else if (!(append_valid && (append_handler == i1[L_W-1:0])) &&
                     replay_pop && (replay_handler == i1[L_W-1:0])) begin
          count[i1] <= count[i1] - COUNT_ONE;
        end
      end
    end
  end

endmodule
