// Candidate queue: 64 entries allocated and retired in start-offset order.
// Entries move FREE -> NEW (anchor lookup pending) -> WAIT (next fragment
// compare pending) -> BUSY (in a lane) -> WAIT ... -> DONE, and retire at
// the head. An entry holds one event; a compare that finds a second end
// while the first is still queued parks the entry and repeats the compare
// once the first event has left, so events of a candidate stay in end order.
// A lane that streams a chain keeps its entry BUSY and takes no new one.
// A resumed entry carries a pending chain of the flow's previous segment: it
// enters WAIT at its saved node, and its first step skips the bytes already
// compared.
module mw_ver_queue #(
    parameter integer POS_W  = 13,
    parameter integer SEQ_W  = 4,
    parameter integer NODE_W = 16
) (
    input  wire                  clk,
    input  wire                  rst_n,
    // allocation from the extractor
    input  wire                  alloc_valid,
    output wire                  alloc_ready,
    input  wire                  alloc_marker,
    input  wire [     SEQ_W-1:0] alloc_seq,
    input  wire [           1:0] alloc_class,
    input  wire [          31:0] alloc_off,
    input  wire [     POS_W-1:0] alloc_ring,
    input  wire                  alloc_resume,
    input  wire [    NODE_W-1:0] alloc_node,
    input  wire [           4:0] alloc_skip,
    input  wire                  alloc_raw,
    // ring state
    input  wire [     POS_W-1:0] commit_pos,
    input  wire [(1<<SEQ_W)-1:0] pkt_ended,
    // anchor lookup
    output reg                   root_valid,
    output reg  [           5:0] root_idx,
    output reg  [     POS_W-1:0] root_ring,
    output reg  [           1:0] root_class,
    output reg  [     SEQ_W-1:0] root_seq,
    input  wire                  rres_valid,
    input  wire [           5:0] rres_idx,
    input  wire                  rres_hit,
    input  wire [    NODE_W-1:0] rres_node,
    // fragment compare lanes, lane l takes the entries of parity l
    output reg  [           1:0] lane_valid,
    output reg  [       2*6-1:0] lane_idx,
    output reg  [  2*NODE_W-1:0] lane_node,
    output reg  [      2*11-1:0] lane_pos,
    output reg  [   2*POS_W-1:0] lane_ring,
    output reg  [   2*SEQ_W-1:0] lane_seq,
    output reg  [       2*8-1:0] lane_pred,
    output reg  [           1:0] lane_root,
    output reg  [           1:0] lane_raw,
    output reg  [           1:0] lane_resume,
    output reg  [       2*5-1:0] lane_skip,
    output reg  [           1:0] lane_qmode,
    output reg  [      2*14-1:0] lane_qual,
    output reg  [      2*11-1:0] lane_qdepth,
    output reg  [       2*6-1:0] lane_qchecked,
    output reg  [           1:0] lane_qdone,
    output reg  [           1:0] lane_qpass,
    input  wire [           1:0] lane_hold,
    output wire [           1:0] lres_event_busy,
    input  wire [           1:0] lres_valid,
    input  wire [       2*6-1:0] lres_idx,
    input  wire [           1:0] lres_end,
    input  wire [      2*14-1:0] lres_content,
    input  wire [      2*11-1:0] lres_depth,
    input  wire [           1:0] lres_stay,
    input  wire [           1:0] lres_park,
    input  wire [           1:0] lres_cont,
    input  wire [  2*NODE_W-1:0] lres_next,
    input  wire [           1:0] lres_raw,
    input  wire [           1:0] lres_cut,
    input  wire [       2*5-1:0] lres_done,
    input  wire [  2*NODE_W-1:0] lres_self_node,
    input  wire [      2*11-1:0] lres_self_pos,
    input  wire [       2*8-1:0] lres_self_pred,
    input  wire [           1:0] lres_self_root,
    input  wire [           1:0] lres_self_raw,
    input  wire [           1:0] lres_qualify,
    input  wire [      2*14-1:0] lres_qual,
    input  wire [           1:0] lres_qstep,
    input  wire [           1:0] lres_qfound,
    input  wire [           1:0] lres_qmore,
    input  wire [           1:0] lres_qretry,
    input  wire [       2*6-1:0] lres_qchecked,
    input  wire [   2*POS_W-1:0] lres_qneed,
    // retirement
    output wire                  head_event,
    output wire [          13:0] head_content,
    output wire [          31:0] head_end_off,
    output wire [     SEQ_W-1:0] head_seq,
    input  wire                  event_take,
    output wire                  marker_done,
    output wire                  retire_valid,
    output wire                  retire_false,
    output wire                  retire_cut,
    output wire [     SEQ_W-1:0] retire_seq,
    output wire [    NODE_W-1:0] retire_node,
    output wire [           4:0] retire_done,
    output wire                  retire_raw,
    output wire                  occupied,
    output wire [     POS_W-1:0] head_ring,
    output wire [           5:0] head_index
);

  localparam integer N = 64;
  localparam [2:0] ST_FREE = 3'd0;
  localparam [2:0] ST_NEW = 3'd1;
  localparam [2:0] ST_WAIT = 3'd2;
  localparam [2:0] ST_BUSY = 3'd3;
  localparam [2:0] ST_DONE = 3'd4;
  localparam [POS_W-1:0] ANCHOR_NEED = 16;
  localparam [POS_W-1:0] WINDOW_NEED = 33;
  localparam [6:0] FULL = 7'd64;

  // Entry control
  reg [2:0] q_state[0:N-1];
  reg q_marker[0:N-1];
  reg q_event[0:N-1];
  reg q_any[0:N-1];
  reg q_cut[0:N-1];
  reg q_parked[0:N-1];
  reg q_qmode[0:N-1];
  reg q_qdone[0:N-1];
  reg q_resume[0:N-1];

  // Entry data
  reg [SEQ_W-1:0] q_seq[0:N-1];
  reg [1:0] q_class[0:N-1];
  reg [31:0] q_off[0:N-1];
  reg [POS_W-1:0] q_ring[0:N-1];
  reg [NODE_W-1:0] q_node[0:N-1];
  reg [10:0] q_pos[0:N-1];
  reg [7:0] q_pred[0:N-1];
  reg q_root[0:N-1];
  reg q_raw[0:N-1];
  reg [POS_W-1:0] q_need[0:N-1];
  reg [13:0] q_content[0:N-1];
  reg [10:0] q_depth[0:N-1];
  reg [13:0] q_qual[0:N-1];
  reg [10:0] q_qdepth[0:N-1];
  reg [5:0] q_qchecked[0:N-1];
  reg q_qpass[0:N-1];
  reg [4:0] q_skip[0:N-1];
  reg [NODE_W-1:0] q_cut_node[0:N-1];
  reg [4:0] q_cut_done[0:N-1];
  reg q_cut_raw[0:N-1];

  // Pointers with a wrap bit
  reg [6:0] head_ptr;
  reg [6:0] tail_ptr;
  reg [6:0] root_ptr;
  wire [6:0] count;

  wire [5:0] head_i = head_ptr[5:0];
  wire [5:0] tail_i = tail_ptr[5:0];
  wire [5:0] root_i = root_ptr[5:0];

  assign count = tail_ptr - head_ptr;
  assign alloc_ready = (count != FULL);
  assign occupied = (count != 7'd0);
  assign head_index = head_i;

  wire alloc_fire = alloc_valid && alloc_ready;

  // Bytes present for an entry
  reg [N-1:0] bytes_ok;
  reg [POS_W-1:0] margin;
  integer need_i;
  integer ready_i;
  integer ctrl_i;
  integer data_i;
  always @* begin
    for (need_i = 0; need_i < N; need_i = need_i + 1) begin
      margin = commit_pos - q_need[need_i];
      bytes_ok[need_i] = pkt_ended[q_seq[need_i]] || !margin[POS_W-1];
    end
  end

  // Anchor lookup in queue order
  wire root_pending = (root_ptr != tail_ptr);
  wire [POS_W-1:0] anchor_margin = commit_pos - (q_ring[root_i] + ANCHOR_NEED);
  wire anchor_ok = pkt_ended[q_seq[root_i]] || !anchor_margin[POS_W-1];
  wire root_skip = root_pending && (q_state[root_i] != ST_NEW);
  wire root_issue = root_pending && (q_state[root_i] == ST_NEW) && anchor_ok;

  // An entry that arrives with no lookup pending is looked up, or passed
  // over, in the cycle it is written. This saves the cycle the slice in
  // front of the queue adds to every candidate.
  wire [POS_W-1:0] alloc_margin = commit_pos - (alloc_ring + ANCHOR_NEED);
  wire alloc_anchor_ok = pkt_ended[alloc_seq] || !alloc_margin[POS_W-1];
  wire alloc_direct = alloc_fire && !root_pending;
  wire alloc_new = !alloc_marker && !alloc_resume;
  wire alloc_root = alloc_direct && alloc_new && alloc_anchor_ok;
  wire alloc_pass = alloc_direct && (!alloc_new || alloc_anchor_ok);

  // Lane selection, oldest first from the head. A qualifier step reads the
  // ring one cycle late, so the issue slot after it stays empty.
  wire [1:0] lane_free = ~lane_hold & ~(lane_valid & lane_qmode);
  reg [31:0] ready_even;
  reg [31:0] ready_odd;
  reg [31:0] age_mask;
  always @* begin
    for (ready_i = 0; ready_i < 32; ready_i = ready_i + 1) begin
      ready_even[ready_i] = lane_free[0] && (q_state[2*ready_i] == ST_WAIT) && !(q_parked[2*ready_i] && q_event[2*ready_i]) && bytes_ok[2*ready_i];
      ready_odd[ready_i] = lane_free[1] && (q_state[2*ready_i+1] == ST_WAIT) && !(q_parked[2*ready_i+1] && q_event[2*ready_i+1]) && bytes_ok[2*ready_i+1];
      age_mask[ready_i] = (ready_i >= head_i[5:1]);
    end
  end

  wire [31:0] even_old = ready_even & age_mask;
  wire [31:0] odd_old = ready_odd & age_mask;
  wire [31:0] even_vec = (even_old != 32'd0) ? even_old : ready_even;
  wire [31:0] odd_vec = (odd_old != 32'd0) ? odd_old : ready_odd;
  wire even_found;
  wire odd_found;
  wire [4:0] even_pick;
  wire [4:0] odd_pick;

  mw_ffs #(
      .N    (32),
      .IDX_W(5)
  ) u_even_pick (
      .vec  (even_vec),
      .found(even_found),
      .index(even_pick)
  );

  mw_ffs #(
      .N    (32),
      .IDX_W(5)
  ) u_odd_pick (
      .vec  (odd_vec),
      .found(odd_found),
      .index(odd_pick)
  );

  wire [5:0] even_idx = {even_pick, 1'b0};
  wire [5:0] odd_idx = {odd_pick, 1'b1};

  // Head
  wire head_alloc = (head_ptr != tail_ptr) && (head_ptr != root_ptr);
  wire head_is_marker = head_alloc && q_marker[head_i];
  assign head_event = head_alloc && !q_marker[head_i] && q_event[head_i];
  assign head_content = q_content[head_i];
  assign head_end_off = q_off[head_i] + {21'd0, q_depth[head_i]} - 32'd1;
  assign head_seq = q_seq[head_i];
  wire head_done = head_alloc && !q_marker[head_i] && (q_state[head_i] == ST_DONE);
  wire head_free = head_is_marker || (head_done && (!q_event[head_i] || event_take));

  assign marker_done  = head_is_marker;
  assign retire_valid = head_free && !head_is_marker;
  assign retire_false = !q_any[head_i] && !q_cut[head_i];
  assign retire_cut   = q_cut[head_i];
  assign retire_seq   = q_seq[head_i];
  assign retire_node  = q_cut_node[head_i];
  assign retire_done  = q_cut_done[head_i];
  assign retire_raw   = q_cut_raw[head_i];

  // Head ring position for the ring room, registered to keep the read of
  // q_ring off the input ready path. Both the head and the entry after it are
  // read from the pointer, and the head's retirement only picks one. An entry
  // written where the next head will be is taken from the allocation.
  wire [5:0] after_i = head_i + 6'd1;
  wire [6:0] next_count = count - {6'd0, head_free};
  reg [POS_W-1:0] head_ring_next;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_ring_next <= {POS_W{1'b0}};
    end else if (alloc_fire && (next_count == 7'd0)) begin
      head_ring_next <= alloc_ring;
    end else begin
      head_ring_next <= head_free ? q_ring[after_i] : q_ring[head_i];
    end
  end
  assign head_ring = head_ring_next;

  // Pointers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_ptr <= 7'd0;
      tail_ptr <= 7'd0;
      root_ptr <= 7'd0;
    end else begin
      if (alloc_fire) begin
        tail_ptr <= tail_ptr + 7'd1;
      end
      if (root_skip || root_issue || alloc_pass) begin
        root_ptr <= root_ptr + 7'd1;
      end
      if (head_free) begin
        head_ptr <= head_ptr + 7'd1;
      end
    end
  end

  // Issue registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      root_valid <= 1'b0;
      lane_valid <= 2'b00;
      lane_qmode <= 2'b00;
      lane_qdone <= 2'b00;
    end else begin
      root_valid <= root_issue || alloc_root;
      lane_valid <= {odd_found, even_found};
      lane_qmode <= {odd_found && q_qmode[odd_idx], even_found && q_qmode[even_idx]};
      lane_qdone <= {q_qdone[odd_idx], q_qdone[even_idx]};
    end
  end

  always @(posedge clk) begin
    root_idx <= root_i;
    root_ring <= root_pending ? q_ring[root_i] : alloc_ring;
    root_class <= root_pending ? q_class[root_i] : alloc_class;
    root_seq <= root_pending ? q_seq[root_i] : alloc_seq;
    lane_idx <= {odd_idx, even_idx};
    lane_node <= {q_node[odd_idx], q_node[even_idx]};
    lane_pos <= {q_pos[odd_idx], q_pos[even_idx]};
    lane_ring <= {q_ring[odd_idx], q_ring[even_idx]};
    lane_seq <= {q_seq[odd_idx], q_seq[even_idx]};
    lane_pred <= {q_pred[odd_idx], q_pred[even_idx]};
    lane_root <= {q_root[odd_idx], q_root[even_idx]};
    lane_raw <= {q_raw[odd_idx], q_raw[even_idx]};
    lane_resume <= {q_resume[odd_idx], q_resume[even_idx]};
    lane_skip <= {q_skip[odd_idx], q_skip[even_idx]};
    lane_qual <= {q_qual[odd_idx], q_qual[even_idx]};
    lane_qdepth <= {q_qdepth[odd_idx], q_qdepth[even_idx]};
    lane_qchecked <= {q_qchecked[odd_idx], q_qchecked[even_idx]};
    lane_qpass <= {q_qpass[odd_idx], q_qpass[even_idx]};
  end

  // Lane results, a parked entry repeats its compare
  wire [5:0] result_idx[0:1];
  assign result_idx[0]   = lres_idx[5:0];
  assign result_idx[1]   = lres_idx[11:6];
  assign lres_event_busy = {q_event[result_idx[1]], q_event[result_idx[0]]};

  // Entry control updates
  integer ctrl_l;
  integer data_l;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (ctrl_i = 0; ctrl_i < N; ctrl_i = ctrl_i + 1) begin
        q_state[ctrl_i]  <= ST_FREE;
        q_marker[ctrl_i] <= 1'b0;
        q_event[ctrl_i]  <= 1'b0;
        q_any[ctrl_i]    <= 1'b0;
        q_cut[ctrl_i]    <= 1'b0;
        q_parked[ctrl_i] <= 1'b0;
        q_qmode[ctrl_i]  <= 1'b0;
        q_qdone[ctrl_i]  <= 1'b0;
        q_resume[ctrl_i] <= 1'b0;
      end
    end else begin
      for (ctrl_i = 0; ctrl_i < N; ctrl_i = ctrl_i + 1) begin
        if (alloc_fire && (tail_i == ctrl_i[5:0])) begin
          q_state[ctrl_i]  <= alloc_marker ? ST_DONE : (alloc_resume ? ST_WAIT : (alloc_root ? ST_BUSY : ST_NEW));
          q_resume[ctrl_i] <= alloc_resume && !alloc_marker;
          q_marker[ctrl_i] <= alloc_marker;
          q_event[ctrl_i] <= 1'b0;
          q_any[ctrl_i] <= 1'b0;
          q_cut[ctrl_i] <= 1'b0;
          q_parked[ctrl_i] <= 1'b0;
          q_qmode[ctrl_i] <= 1'b0;
          q_qdone[ctrl_i] <= 1'b0;
        end
        if (root_issue && (root_i == ctrl_i[5:0])) begin
          q_state[ctrl_i] <= ST_BUSY;
        end
        if (rres_valid && (rres_idx == ctrl_i[5:0])) begin
          q_state[ctrl_i] <= rres_hit ? ST_WAIT : ST_DONE;
        end
        if (even_found && (even_idx == ctrl_i[5:0])) begin
          q_state[ctrl_i]  <= ST_BUSY;
          q_parked[ctrl_i] <= 1'b0;
        end
        if (odd_found && (odd_idx == ctrl_i[5:0])) begin
          q_state[ctrl_i]  <= ST_BUSY;
          q_parked[ctrl_i] <= 1'b0;
        end
        for (ctrl_l = 0; ctrl_l < 2; ctrl_l = ctrl_l + 1) begin
          if (lres_valid[ctrl_l] && (result_idx[ctrl_l] == ctrl_i[5:0])) begin
            if (lres_qstep[ctrl_l]) begin
              q_state[ctrl_i] <= ST_WAIT;
              if (!lres_qretry[ctrl_l] && !lres_qmore[ctrl_l]) begin
                q_qmode[ctrl_i] <= 1'b0;
                q_qdone[ctrl_i] <= 1'b1;
              end
            end else if (lres_qualify[ctrl_l]) begin
              q_state[ctrl_i] <= ST_WAIT;
              q_qmode[ctrl_i] <= 1'b1;
              q_qdone[ctrl_i] <= 1'b0;
            end else if (lres_park[ctrl_l]) begin
              q_state[ctrl_i]  <= ST_WAIT;
              q_parked[ctrl_i] <= 1'b1;
            end else begin
              q_qdone[ctrl_i]  <= 1'b0;
              q_resume[ctrl_i] <= 1'b0;
              if (lres_end[ctrl_l]) begin
                q_event[ctrl_i] <= 1'b1;
                q_any[ctrl_i]   <= 1'b1;
              end
              if (lres_stay[ctrl_l]) begin
                q_state[ctrl_i] <= ST_BUSY;
              end else if (lres_cont[ctrl_l]) begin
                q_state[ctrl_i] <= ST_WAIT;
              end else begin
                q_state[ctrl_i] <= ST_DONE;
                q_cut[ctrl_i]   <= lres_cut[ctrl_l];
              end
            end
          end
        end
        if (event_take && (head_i == ctrl_i[5:0])) begin
          q_event[ctrl_i] <= 1'b0;
        end
        if (head_free && (head_i == ctrl_i[5:0])) begin
          q_state[ctrl_i] <= ST_FREE;
        end
      end
    end
  end

  // Entry data updates
  always @(posedge clk) begin
    for (data_i = 0; data_i < N; data_i = data_i + 1) begin
      if (alloc_fire && (tail_i == data_i[5:0])) begin
        q_seq[data_i]   <= alloc_seq;
        q_class[data_i] <= alloc_class;
        q_off[data_i]   <= alloc_off;
        q_ring[data_i]  <= alloc_ring;
        q_node[data_i]  <= alloc_node;
        q_pos[data_i]   <= 11'd0;
        q_pred[data_i]  <= 8'd0;
        q_root[data_i]  <= 1'b0;
        q_raw[data_i]   <= alloc_raw;
        q_skip[data_i]  <= alloc_skip;
        q_need[data_i]  <= alloc_ring + WINDOW_NEED;
      end
      if (rres_valid && (rres_idx == data_i[5:0])) begin
        q_node[data_i] <= rres_node;
        q_pos[data_i]  <= 11'd0;
        q_pred[data_i] <= 8'd0;
        q_root[data_i] <= 1'b1;
        q_raw[data_i]  <= 1'b1;
        q_need[data_i] <= q_ring[data_i] + WINDOW_NEED;
      end
      for (data_l = 0; data_l < 2; data_l = data_l + 1) begin
        if (lres_valid[data_l] && (result_idx[data_l] == data_i[5:0])) begin
          if (lres_qstep[data_l]) begin
            if (lres_qretry[data_l]) begin
              q_need[data_i] <= lres_qneed[POS_W*data_l+:POS_W];
            end else if (lres_qmore[data_l]) begin
              q_qchecked[data_i] <= lres_qchecked[6*data_l+:6];
            end else begin
              q_qpass[data_i] <= lres_qfound[data_l];
              q_need[data_i]  <= q_ring[data_i] + {{(POS_W - 11) {1'b0}}, q_pos[data_i]} + WINDOW_NEED;
            end
          end else if (lres_park[data_l] || lres_qualify[data_l]) begin
            q_node[data_i] <= lres_self_node[NODE_W*data_l+:NODE_W];
            q_pos[data_i]  <= lres_self_pos[11*data_l+:11];
            q_pred[data_i] <= lres_self_pred[8*data_l+:8];
            q_root[data_i] <= lres_self_root[data_l];
            q_raw[data_i]  <= lres_self_raw[data_l];
            if (lres_qualify[data_l]) begin
              q_qual[data_i] <= lres_qual[14*data_l+:14];
              q_qdepth[data_i] <= lres_depth[11*data_l+:11];
              q_qchecked[data_i] <= 6'd0;
              q_need[data_i]     <= q_ring[data_i] + {{(POS_W - 11) {1'b0}}, lres_depth[11*data_l+:11]} + WINDOW_NEED;
            end else begin
              q_need[data_i] <= q_ring[data_i] + {{(POS_W - 11) {1'b0}}, lres_self_pos[11*data_l+:11]} + WINDOW_NEED;
            end
          end else begin
            if (lres_end[data_l]) begin
              q_content[data_i] <= lres_content[14*data_l+:14];
              q_depth[data_i]   <= lres_depth[11*data_l+:11];
            end
            if (lres_cut[data_l]) begin
              q_cut_node[data_i] <= lres_self_node[NODE_W*data_l+:NODE_W];
              q_cut_done[data_i] <= lres_done[5*data_l+:5];
              q_cut_raw[data_i]  <= lres_raw[data_l];
            end
            if (!lres_stay[data_l] && lres_cont[data_l]) begin
              q_node[data_i] <= lres_next[NODE_W*data_l+:NODE_W];
              q_pos[data_i] <= lres_depth[11*data_l+:11];
              q_pred[data_i] <= lres_self_node[NODE_W*data_l+:8];
              q_root[data_i] <= 1'b0;
              q_raw[data_i] <= lres_raw[data_l];
              q_need[data_i] <= q_ring[data_i] + {{(POS_W - 11) {1'b0}}, lres_depth[11*data_l+:11]} + WINDOW_NEED;
            end
          end
        end
      end
    end
  end

endmodule
