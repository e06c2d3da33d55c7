// Fragment compare lane: one pattern node against 32 payload bytes a cycle.
// A step reads one node and the ring window at its byte position, stage 2
// registers both with the bytes left in a sealed packet, and stage 3
// compares, checks the glue (kind and predecessor tag) and picks the child
// by the next folded byte. A step whose node is full and continues to its
// only child at the next address starts a stream: the lane then issues the
// following steps one a cycle at node + 1 and 32 bytes on, ahead of their
// parents' results, and drops them once a result leaves the chain, so a
// wrong guess costs only the slots it took.
//
// A wide node has its children in 2^k select nodes from its first child
// link on, one per value of the next raw byte's low k bits, so one more step
// finds the child. A select node compares no byte, picks its child by the
// byte at its position, and gives its event only after a raw match when it
// is case-sensitive (the case twin of its parent's string). With k = 0 the
// select node follows without the next byte.
//
// A resumed step continues a chain of the previous segment. It skips the glue
// check and the bytes already compared, and with no byte left to compare it
// only picks the child by the segment's first byte.
//
// A qualifier step reads its VER_QUAL entry first and the ring one cycle
// later, when the window position is known. The queue and the stream leave
// the lane's next issue slot free for that read.
module mw_ver_lane #(
    parameter integer POS_W  = 13,
    parameter integer SEQ_W  = 4,
    parameter integer NODE_W = 16,
    parameter integer NODES  = 49152,
    parameter integer QUALS  = 16384
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          issue_valid,
    input  wire [                   5:0] issue_idx,
    input  wire [            NODE_W-1:0] issue_node,
    input  wire [                  10:0] issue_pos,
    input  wire [             POS_W-1:0] issue_ring,
    input  wire [             SEQ_W-1:0] issue_seq,
    input  wire [                   7:0] issue_pred,
    input  wire                          issue_root,
    input  wire                          issue_raw,
    input  wire                          issue_resume,
    input  wire [                   4:0] issue_skip,
    input  wire                          issue_qmode,
    input  wire [                  13:0] issue_qual,
    input  wire [                  10:0] issue_qdepth,
    input  wire [                   5:0] issue_qchecked,
    input  wire                          issue_qdone,
    input  wire                          issue_qpass,
    input  wire [        (1<<SEQ_W)-1:0] pkt_ended,
    input  wire [((1<<SEQ_W)*POS_W)-1:0] pkt_end_ring,
    input  wire [             POS_W-1:0] commit_pos,
    output wire                          hold,
    input  wire [                   5:0] head_idx,
    output wire                          ring_rd_en,
    output wire [             POS_W-1:0] ring_rd_pos,
    input  wire [                 263:0] ring_window,
    input  wire                          node_wr_en,
    input  wire [            NODE_W-1:0] node_wr_addr,
    input  wire [                 503:0] node_wr_data,
    input  wire                          qual_wr_en,
    input  wire [                  13:0] qual_wr_addr,
    input  wire [                  43:0] qual_wr_data,
    input  wire                          event_busy,
    output wire                          out_valid,
    output wire [                   5:0] out_idx,
    output wire                          out_end,
    output wire [                  13:0] out_content,
    output wire [                  10:0] out_depth,
    output wire                          out_stay,
    output wire                          out_park,
    output wire                          out_cont,
    output wire [            NODE_W-1:0] out_next,
    output wire                          out_raw,
    output wire                          out_cut,
    output wire [                   4:0] out_done,
    output wire [            NODE_W-1:0] out_self_node,
    output wire [                  10:0] out_self_pos,
    output wire [                   7:0] out_self_pred,
    output wire                          out_self_root,
    output wire                          out_self_raw,
    output wire                          out_qualify,
    output wire [                  13:0] out_qual,
    output wire                          out_qstep,
    output wire                          out_qfound,
    output wire                          out_qmore,
    output wire                          out_qretry,
    output wire [                   5:0] out_qchecked,
    output wire [             POS_W-1:0] out_qneed
);

  `include "mw_tbl.vh"

  localparam [10:0] MAX_DEPTH = 11'd1024;
  localparam [5:0] NO_LIMIT = 6'd63;
  localparam [5:0] FULL_FRAGMENT = 6'd32;
  localparam [10:0] STEP = 11'd32;
  localparam [POS_W-1:0] WINDOW_NEED = 33;
  localparam [NODE_W-1:0] NODE_ONE = 1;
  localparam [6:0] QUAL_SPAN_BASE = 7'd34;

  // Stream state
  reg stream_active;
  reg [5:0] stream_idx;
  reg [NODE_W-1:0] stream_node;
  reg [10:0] stream_pos;
  reg [POS_W-1:0] stream_ring;
  reg [SEQ_W-1:0] stream_seq;
  reg kill;
  reg s1_valid;
  reg s1_qmode;

  assign hold = stream_active;

  // Next stream step and the one after it. A stream that runs into bytes not
  // yet written stops and frees the lane, except for the queue's head entry,
  // which waits: the bytes the head needs always arrive, and it must finish
  // first anyway.
  wire [POS_W-1:0] stream_at = stream_ring + {{(POS_W - 11) {1'b0}}, stream_pos};
  wire [POS_W-1:0] now_margin = commit_pos - (stream_at + WINDOW_NEED);
  wire [POS_W-1:0] after_margin = commit_pos - (stream_at + WINDOW_NEED + 13'd32);
  wire now_ok = pkt_ended[stream_seq] || !now_margin[POS_W-1];
  wire after_ok = pkt_ended[stream_seq] || !after_margin[POS_W-1] || (stream_idx == head_idx);
  wire after_depth_ok = (stream_pos + STEP) < MAX_DEPTH;
  wire qual_read_slot = s1_valid && s1_qmode;
  wire stream_issue = stream_active && now_ok && !issue_valid && !qual_read_slot;
  wire stream_followed = after_ok && after_depth_ok;

  // Stage 1
  wire c0_valid = issue_valid || stream_issue;
  wire c0_qmode = issue_valid && issue_qmode;
  wire [5:0] c0_idx = issue_valid ? issue_idx : stream_idx;
  wire [NODE_W-1:0] c0_node = issue_valid ? issue_node : stream_node;
  wire [10:0] c0_pos = issue_valid ? issue_pos : stream_pos;
  wire [POS_W-1:0] c0_ring = issue_valid ? issue_ring : stream_ring;
  wire [SEQ_W-1:0] c0_seq = issue_valid ? issue_seq : stream_seq;
  wire [7:0] c0_parent_tag = stream_node[7:0] - 8'd1;
  wire [7:0] c0_pred = issue_valid ? issue_pred : c0_parent_tag;
  wire [POS_W-1:0] c0_at = c0_ring + {{(POS_W - 11) {1'b0}}, c0_pos};

  wire [VN_W-1:0] node_data;
  wire [VQ_W-1:0] qual_data;

  mw_ram_1r1w #(
      .WIDTH (VN_W),
      .DEPTH (NODES),
      .ADDR_W(NODE_W)
  ) u_nodes (
      .clk    (clk),
      .rd_en  (c0_valid && !c0_qmode),
      .rd_addr(c0_node),
      .rd_data(node_data),
      .wr_en  (node_wr_en),
      .wr_addr(node_wr_addr),
      .wr_data(node_wr_data)
  );

  mw_ram_1r1w #(
      .WIDTH (VQ_W),
      .DEPTH (QUALS),
      .ADDR_W(14)
  ) u_quals (
      .clk    (clk),
      .rd_en  (c0_qmode),
      .rd_addr(issue_qual),
      .rd_data(qual_data),
      .wr_en  (qual_wr_en),
      .wr_addr(qual_wr_addr),
      .wr_data(qual_wr_data)
  );

  reg [5:0] s1_idx;
  reg [NODE_W-1:0] s1_node;
  reg [10:0] s1_pos;
  reg [POS_W-1:0] s1_ring;
  reg [POS_W-1:0] s1_at;
  reg [SEQ_W-1:0] s1_seq;
  reg [7:0] s1_pred;
  reg s1_root;
  reg s1_raw;
  reg s1_resume;
  reg [4:0] s1_skip;
  reg s1_spec;
  reg s1_followed;
  reg [10:0] s1_qdepth;
  reg [5:0] s1_qchecked;
  reg s1_qdone;
  reg s1_qpass;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_qmode <= 1'b0;
    end else begin
      s1_valid <= c0_valid;
      s1_qmode <= c0_qmode;
    end
  end

  always @(posedge clk) begin
    s1_idx      <= c0_idx;
    s1_node     <= c0_node;
    s1_pos      <= c0_pos;
    s1_ring     <= c0_ring;
    s1_at       <= c0_at;
    s1_seq      <= c0_seq;
    s1_pred     <= c0_pred;
    s1_root     <= issue_valid && issue_root;
    s1_raw      <= issue_valid && issue_raw;
    s1_resume   <= issue_valid && issue_resume && !issue_qmode;
    s1_skip     <= issue_skip;
    s1_spec     <= !issue_valid;
    s1_followed <= !issue_valid && stream_followed;
    s1_qdepth   <= issue_qdepth;
    s1_qchecked <= issue_qchecked;
    s1_qdone    <= issue_valid && issue_qdone;
    s1_qpass    <= issue_qpass;
  end

  // Qualifier window position
  wire [10:0] qual_dist = qual_data[VQ_DIST_LSB+:VQ_DIST_W];
  wire [POS_W-1:0] qual_at = s1_ring + {{(POS_W - 11) {1'b0}}, s1_qdepth} + {{(POS_W - 11) {1'b0}}, qual_dist}
      + {{(POS_W - 6) {1'b0}}, s1_qchecked} - 13'd1;
  wire [POS_W-1:0] qual_margin = commit_pos - (qual_at + WINDOW_NEED);

  // Ring port: node steps read in stage 0, qualifier steps in stage 1
  assign ring_rd_en  = (c0_valid && !c0_qmode) || qual_read_slot;
  assign ring_rd_pos = qual_read_slot ? qual_at : c0_at;

  // Bytes left before the end of a sealed packet
  wire [POS_W-1:0] s1_read_at = s1_qmode ? qual_at : s1_at;
  wire [POS_W-1:0] end_ring = pkt_end_ring[POS_W*s1_seq+:POS_W];
  wire [POS_W-1:0] left = end_ring - s1_read_at;
  // A qualifier window can start past the end, which shows as a negative distance
  wire [5:0] left_capped = left[POS_W-1] ? 6'd0 : ((left >= {{(POS_W - 6) {1'b0}}, NO_LIMIT}) ? NO_LIMIT : left[5:0]);
  wire [5:0] s1_left = pkt_ended[s1_seq] ? left_capped : NO_LIMIT;
  wire s1_qready = pkt_ended[s1_seq] || !qual_margin[POS_W-1];

  // Stage 2
  reg s2_valid;
  reg s2_qmode;
  reg [5:0] s2_idx;
  reg [NODE_W-1:0] s2_node;
  reg [10:0] s2_pos;
  reg [POS_W-1:0] s2_ring;
  reg [SEQ_W-1:0] s2_seq;
  reg [7:0] s2_pred;
  reg s2_root;
  reg s2_raw;
  reg s2_resume;
  reg [4:0] s2_skip;
  reg s2_spec;
  reg s2_followed;
  reg [5:0] s2_left;
  reg [VN_W-1:0] s2_data;
  reg [263:0] s2_window;
  reg [VQ_W-1:0] s2_qual;
  reg [5:0] s2_qchecked;
  reg s2_qready;
  reg [POS_W-1:0] s2_qat;
  reg s2_qdone;
  reg s2_qpass;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
      s2_qmode <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
      s2_qmode <= s1_qmode;
    end
  end

  always @(posedge clk) begin
    s2_idx      <= s1_idx;
    s2_node     <= s1_node;
    s2_pos      <= s1_pos;
    s2_ring     <= s1_ring;
    s2_seq      <= s1_seq;
    s2_pred     <= s1_pred;
    s2_root     <= s1_root;
    s2_raw      <= s1_raw;
    s2_resume   <= s1_resume;
    s2_skip     <= s1_skip;
    s2_spec     <= s1_spec;
    s2_followed <= s1_followed;
    s2_left     <= s1_left;
    s2_data     <= node_data;
    s2_window   <= ring_window;
    s2_qual     <= qual_data;
    s2_qchecked <= s1_qchecked;
    s2_qready   <= s1_qready;
    s2_qat      <= qual_at;
    s2_qdone    <= s1_qdone;
    s2_qpass    <= s1_qpass;
  end

  // Node fields
  wire [255:0] frag = s2_data[VN_BYTES_LSB+:256];
  wire [5:0] frag_len = s2_data[VN_LEN_LSB+:VN_LEN_W];
  wire [1:0] kind = s2_data[VN_KIND_LSB+:2];
  wire [7:0] pred = s2_data[VN_PRED_LSB+:VN_PRED_W];
  wire case_exact = s2_data[VN_CASE_LSB];
  wire ends_here = s2_data[VN_END_LSB];
  wire [13:0] content = s2_data[VN_CONTENT_LSB+:14];
  wire [3:0] child_count = s2_data[VN_CHILD_CNT_LSB+:VN_CHILD_CNT_W];
  wire [VN_CHILD_N*VN_CHILD_W-1:0] children = s2_data[VN_CHILD_LSB+:VN_CHILD_N*VN_CHILD_W];
  wire qual_valid = s2_data[VN_QUAL_VALID_LSB];
  wire [13:0] qual_index = s2_data[VN_QUAL_LSB+:VN_QUAL_W];
  wire select_node = s2_data[VN_SELECT_LSB];
  wire wide = s2_data[VN_WIDE_LSB];
  wire [2:0] wide_bits = s2_data[VN_WIDE_BITS_LSB+:VN_WIDE_BITS_W];

  // A resumed step with nothing to skip had compared its whole node
  wire resume_whole = s2_resume && (s2_skip == 5'd0);
  wire [5:0] skip_len = s2_resume ? {1'b0, s2_skip} : 6'd0;
  wire [5:0] cmp_len = (resume_whole || select_node) ? 6'd0 : frag_len;

  // Raw match so far, carried from step to step inside a stream
  reg stream_raw_chain;
  wire raw_in = s2_spec ? stream_raw_chain : s2_raw;

  // Byte compares
  reg [31:0] raw_miss;
  reg [31:0] fold_miss;
  reg [7:0] seen;
  reg [7:0] stored;
  integer j;
  always @* begin
    for (j = 0; j < 32; j = j + 1) begin
      seen = s2_window[8*j+:8];
      stored = frag[8*j+:8];
      raw_miss[j] = (seen != stored) && (j >= skip_len) && (j < cmp_len) && (j < s2_left);
      fold_miss[j] = (fold(seen) != fold(stored)) && (j >= skip_len) && (j < cmp_len) &&
          (j < s2_left);
    end
  end

  // Child by the next folded byte
  wire [7:0] next_raw = s2_window[{cmp_len, 3'b000}+:8];
  wire [7:0] next_byte = fold(next_raw);
  reg [7:0] child_hit;
  integer k;
  always @* begin
    for (k = 0; k < VN_CHILD_N; k = k + 1) begin
      child_hit[k] = (k < child_count) && (children[VN_CHILD_W*k+:8] == next_byte);
    end
  end

  wire child_found;
  wire [2:0] child_pick;

  mw_ffs #(
      .N    (8),
      .IDX_W(3)
  ) u_child (
      .vec  (child_hit),
      .found(child_found),
      .index(child_pick)
  );

  wire [VN_CHILD_W-1:0] child_entry = children[VN_CHILD_W*child_pick+:VN_CHILD_W];
  wire [7:0] wide_mask = ~(8'hFF << wide_bits);
  wire [NODE_W-1:0] wide_base = children[8+:NODE_W];
  // The select takes the raw byte, so with k = 6 the two cases of a letter part
  wire [NODE_W-1:0] wide_child = wide_base + {{(NODE_W - 8) {1'b0}}, next_raw & wide_mask};
  wire [NODE_W-1:0] child_node = wide ? wide_child : child_entry[VN_CHILD_W-1:8];
  wire unused_child_bits = ^child_entry[7:0];
  wire child_ok = wide || child_found;
  wire need_next = !(wide && (wide_bits == 3'd0));

  // Glue: roots are whole or first, later fragments middle or last with the parent's tag
  wire glue_ok = s2_resume || (s2_root ? (((kind == KIND_WHOLE) || (kind == KIND_FIRST)) && (pred == 8'd0))
                         : (((kind == KIND_MIDDLE) || (kind == KIND_LAST)) && (pred == s2_pred)));
  wire inner = (kind == KIND_FIRST) || (kind == KIND_MIDDLE);
  wire has_children = inner && (wide || (child_count != 4'd0));
  wire [10:0] depth = s2_pos + {5'd0, cmp_len};
  wire short_frag = (cmp_len > s2_left);
  wire raw_same = (raw_miss == 32'd0);
  wire path_miss = !select_node && (case_exact ? (!raw_same || !raw_in) : (fold_miss != 32'd0));
  wire bad_len = select_node ? (frag_len != 6'd0) : ((frag_len == 6'd0) || (frag_len > 6'd32));
  wire fail = !glue_ok || path_miss || bad_len || (depth > MAX_DEPTH);
  wire end_ok = !select_node || !case_exact || raw_in;
  wire next_present = (cmp_len < s2_left);
  wire continues = !fail && !short_frag && has_children && (next_present || !need_next) && child_ok;

  // Qualifier search over up to 34 - length start positions of the window
  wire [23:0] qual_bytes = s2_qual[VQ_BYTES_LSB+:24];
  wire [1:0] qual_len = s2_qual[VQ_LEN_LSB+:2];
  wire qual_case = s2_qual[VQ_CASE_LSB];
  wire [5:0] qual_window = s2_qual[VQ_WINDOW_LSB+:VQ_WINDOW_W];
  wire [5:0] qual_rest = qual_window - s2_qchecked;
  wire [6:0] qual_span = QUAL_SPAN_BASE - {5'd0, qual_len};
  wire [279:0] qual_seen = {16'd0, ring_window};
  reg [32:0] qual_hit;
  reg [7:0] qual_byte;
  reg [7:0] want_byte;
  reg byte_ok;
  wire [31:0] qual_len_int = {30'd0, qual_len};
  integer q;
  integer b;
  always @* begin
    for (q = 0; q < 33; q = q + 1) begin
      qual_hit[q] = (q < qual_rest) && ((q + qual_len_int) <= s2_left) && ((q + qual_len_int) <= 33) && (qual_len != 2'd0);
      for (b = 0; b < 3; b = b + 1) begin
        qual_byte = qual_seen[8*(q+b)+:8];
        want_byte = qual_bytes[8*b+:8];
        byte_ok   = qual_case ? (qual_byte == want_byte) : (fold(qual_byte) == fold(want_byte));
        if ((b < qual_len) && !byte_ok) begin
          qual_hit[q] = 1'b0;
        end
      end
    end
  end
  wire qual_found = (qual_hit != 33'd0);
  wire qual_more = !qual_found && ({1'b0, qual_rest} > qual_span) && ((qual_span + {5'd0, qual_len}) <= {1'b0, s2_left});

  // Stage 3
  reg r_valid;
  reg r_qmode;
  reg [5:0] r_idx;
  reg r_end;
  reg [13:0] r_content;
  reg [10:0] r_depth;
  reg r_cont;
  reg r_chain;
  reg [NODE_W-1:0] r_next;
  reg r_raw;
  reg r_cut;
  reg [4:0] r_done;
  reg [NODE_W-1:0] r_node;
  reg [10:0] r_pos;
  reg [POS_W-1:0] r_ring;
  reg [SEQ_W-1:0] r_seq;
  reg [7:0] r_pred;
  reg r_root;
  reg r_raw_in;
  reg r_spec;
  reg r_followed;
  reg r_qual_valid;
  reg [13:0] r_qual;
  reg r_qdone;
  reg r_qpass;
  reg r_qfound;
  reg r_qmore;
  reg r_qretry;
  reg [5:0] r_qchecked;
  reg [POS_W-1:0] r_qneed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid <= 1'b0;
      r_qmode <= 1'b0;
    end else begin
      r_valid <= s2_valid;
      r_qmode <= s2_qmode;
    end
  end

  always @(posedge clk) begin
    r_idx <= s2_idx;
    r_end <= !fail && !short_frag && ends_here && !resume_whole && end_ok;
    r_content <= content;
    r_depth <= depth;
    r_cont <= continues;
    r_chain      <= continues && !wide && (frag_len == FULL_FRAGMENT) && (child_node == s2_node + NODE_ONE);
    r_next <= child_node;
    r_raw <= raw_in && raw_same;
    r_cut <= !fail && (short_frag || (has_children && need_next && !next_present));
    r_done <= short_frag ? s2_left[4:0] : 5'd0;
    r_node <= s2_node;
    r_pos <= s2_pos;
    r_ring <= s2_ring;
    r_seq <= s2_seq;
    r_pred <= s2_pred;
    r_root <= s2_root;
    r_raw_in <= raw_in;
    r_spec <= s2_spec;
    r_followed <= s2_followed;
    r_qual_valid <= qual_valid;
    r_qual <= qual_index;
    r_qdone <= s2_qdone;
    r_qpass <= s2_qpass;
    r_qfound <= s2_qready && qual_found;
    r_qmore <= s2_qready && qual_more;
    r_qretry <= !s2_qready;
    r_qchecked <= s2_qchecked + qual_span[5:0];
    r_qneed <= s2_qat + WINDOW_NEED;
  end

  // Result: a step of a dropped stream is ignored. A string with a qualifier
  // first sends its entry to the qualifier search and repeats the step after.
  wire [POS_W-1:0] start_margin = commit_pos - (r_ring + {{(POS_W - 11) {1'b0}}, r_depth} + WINDOW_NEED);
  wire start_bytes = pkt_ended[r_seq] || !start_margin[POS_W-1];
  wire dropped = r_spec && kill;
  wire live = r_valid && !dropped;
  wire node_step = !r_qmode;
  wire qualify = node_step && r_end && r_qual_valid && !r_qdone;
  wire event_found = node_step && r_end && (!r_qual_valid || (r_qdone && r_qpass));
  wire park = event_found && event_busy;
  wire chain = node_step && r_chain && !park && !qualify;
  wire start = live && chain && !r_followed && !stream_active && (start_bytes || (r_idx == head_idx)) &&
      (r_depth < MAX_DEPTH);
  wire stay = chain && (r_followed || start);
  wire leave = live && r_spec && !stay;

  assign out_valid     = live;
  assign out_idx       = r_idx;
  assign out_end       = event_found && !park;
  assign out_content   = r_content;
  assign out_depth     = r_depth;
  assign out_stay      = stay;
  assign out_park      = park;
  assign out_cont      = r_cont;
  assign out_next      = r_next;
  assign out_raw       = r_raw;
  assign out_cut       = r_cut;
  assign out_done      = r_done;
  assign out_self_node = r_node;
  assign out_self_pos  = r_pos;
  assign out_self_pred = r_pred;
  assign out_self_root = r_root;
  assign out_self_raw  = r_raw_in;
  assign out_qualify   = qualify;
  assign out_qual      = r_qual;
  assign out_qstep     = r_qmode;
  assign out_qfound    = r_qfound;
  assign out_qmore     = r_qmore;
  assign out_qretry    = r_qretry;
  assign out_qchecked  = r_qchecked;
  assign out_qneed     = r_qneed;

  // Stream control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_active <= 1'b0;
      kill          <= 1'b0;
    end else begin
      if (start) begin
        stream_active <= 1'b1;
      end else if (leave || (stream_issue && !stream_followed)) begin
        stream_active <= 1'b0;
      end
      if (leave) begin
        kill <= 1'b1;
      end else if (r_valid && !r_spec) begin
        kill <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      stream_idx  <= r_idx;
      stream_node <= r_next;
      stream_pos  <= r_depth;
      stream_ring <= r_ring;
      stream_seq  <= r_seq;
    end else if (stream_issue) begin
      stream_node <= stream_node + NODE_ONE;
      stream_pos  <= stream_pos + STEP;
    end
    if (start) begin
      stream_raw_chain <= r_raw;
    end else if (s2_valid && s2_spec) begin
      stream_raw_chain <= raw_in && raw_same;
    end
  end

  function automatic [7:0] fold;
    input [7:0] value;
    begin
      fold = ((value >= 8'h41) && (value <= 8'h5A)) ? (value | 8'h20) : value;
    end
  endfunction

endmodule
