// Shared-content groups: header walk, group lines and the checks they select
//
// An event of a shared content holds s2 while we read the shared index once for each distinct
// header ID of the flow, one a cycle. Hits queue their first group line. A group line compares
// its companion dictionary with the set, and the rules whose companions are all present are
// issued as full checks from the line's rule list. Every step moves only when s2 fires, so
// RAM outputs hold across a stall.
module mw_rul_shared (
    clk,
    rst_n,
    clear,
    active,
    fire,
    bank,
    content,
    hdr_ids,
    hdr_first,
    dict,
    dict_present,
    list_rd,
    list_addr,
    list_entry,
    issue,
    issue_rule,
    done,
    index_read,
    group_check,
    tbl_valid,
    tbl_id,
    tbl_bank,
    tbl_addr,
    tbl_data
);
  parameter integer BUCKETS = 8192;
  parameter integer GROUPS = 8192;
  parameter integer LIST_AW = 15;

  `include "mw_stream.vh"
  `include "mw_tbl.vh"

  localparam integer BUCKET_AW = $clog2(BUCKETS);
  localparam integer GROUP_AW = $clog2(GROUPS);
  localparam integer QUEUE_N = HDR_LIST_N;

  input wire clk;
  input wire rst_n;

  // A new beat enters s2, its shared walk may run, and s2 moves this cycle
  input wire clear;
  input wire active;
  input wire fire;
  input wire bank;
  input wire [CONTENT_ID_W-1:0] content;
  input wire [HDR_LIST_N*HDR_ID_W-1:0] hdr_ids;
  input wire [HDR_LIST_N-1:0] hdr_first;

  // Dictionary of the line just read, and which of its contents the set holds
  output wire [RG_DICT_N*CONTENT_ID_W-1:0] dict;
  input wire [RG_DICT_N-1:0] dict_present;

  // Rule list of a line, through the list RAM
  output wire list_rd;
  output wire [LIST_AW-1:0] list_addr;
  input wire [RL_RULES_N*RULE_ID_W-1:0] list_entry;

  output wire issue;
  output wire [RULE_ID_W-1:0] issue_rule;
  output wire done;
  output wire index_read;
  output wire group_check;

  input wire tbl_valid;
  input wire [TBL_ID_W-1:0] tbl_id;
  input wire tbl_bank;
  /* verilator lint_off UNUSEDSIGNAL */
  // Entries are narrower than the bus, addresses shorter than its field
  input wire [TBL_ADDR_W-1:0] tbl_addr;
  input wire [TBL_DATA_W-1:0] tbl_data;
  /* verilator lint_on UNUSEDSIGNAL */

  integer k;
  integer w;
  integer r;
  integer p;
  integer d;

  // ---------------------------------------------------------------------------
  // Header walk: one shared index read a cycle, lowest listed header first
  reg walk_loaded;
  reg [HDR_LIST_N-1:0] walk_left;
  reg index_pending;
  reg [HDR_ID_W-1:0] index_hdr;

  wire [HDR_LIST_N-1:0] walk_now = walk_loaded ? walk_left : hdr_first;
  wire [HDR_LIST_N-1:0] walk_pick = walk_now & (~walk_now + {{(HDR_LIST_N - 1) {1'b0}}, 1'b1});
  reg [HDR_ID_W-1:0] walk_hdr;
  always @* begin
    walk_hdr = {HDR_ID_W{1'b0}};
    for (k = 0; k < HDR_LIST_N; k = k + 1) begin
      if (walk_pick[k]) begin
        walk_hdr = hdr_ids[k*HDR_ID_W+:HDR_ID_W];
      end
    end
  end

  wire walk_step = active && fire;
  assign index_read = walk_step && (walk_now != {HDR_LIST_N{1'b0}});

  // Bucket (content + 3 h) mod BUCKETS, the low bits of the sum
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CONTENT_ID_W+1:0] bucket_sum = {2'b00, content} + {4'b0000, walk_hdr} +
      {3'b000, walk_hdr, 1'b0};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BUCKET_AW-1:0] bucket = bucket_sum[BUCKET_AW-1:0];

  wire index_wr = tbl_valid && (tbl_id == TBL_RUL_SHARED);
  wire [RS_W-1:0] index_entry;

  mw_ram_1r1w #(
      .WIDTH (RS_W),
      .DEPTH (2 * BUCKETS),
      .ADDR_W(BUCKET_AW + 1)
  ) u_index_ram (
      .clk    (clk),
      .rd_en  (index_read),
      .rd_addr({bank, bucket}),
      .rd_data(index_entry),
      .wr_en  (index_wr),
      .wr_addr({tbl_bank, tbl_addr[BUCKET_AW-1:0]}),
      .wr_data(tbl_data[RS_W-1:0])
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_loaded <= 1'b0;
      walk_left <= {HDR_LIST_N{1'b0}};
      index_pending <= 1'b0;
      index_hdr <= {HDR_ID_W{1'b0}};
    end else if (clear) begin
      walk_loaded   <= 1'b0;
      index_pending <= 1'b0;
    end else if (walk_step) begin
      walk_loaded <= 1'b1;
      walk_left <= walk_now & ~walk_pick;
      index_pending <= index_read;
      index_hdr <= walk_hdr;
    end
  end

  // Way match, at most one way holds the pair
  reg index_hit;
  reg [RS_GROUP_W-1:0] index_group;
  always @* begin
    index_hit   = 1'b0;
    index_group = {RS_GROUP_W{1'b0}};
    for (w = 0; w < RS_WAYS; w = w + 1) begin
      if (index_entry[w*RS_WAY_W] &&
          (index_entry[w*RS_WAY_W+RS_CONTENT_LSB+:CONTENT_ID_W] == content) &&
          (index_entry[w*RS_WAY_W+RS_HDR_LSB+:HDR_ID_W] == index_hdr)) begin
        index_hit   = 1'b1;
        index_group = index_entry[w*RS_WAY_W+RS_GROUP_LSB+:RS_GROUP_W];
      end
    end
  end

  wire queue_push = walk_step && index_pending && index_hit;

  // ---------------------------------------------------------------------------
  // First lines of the hit groups, in header order
  reg [RS_GROUP_W-1:0] queue[0:QUEUE_N-1];
  reg [4:0] queue_count;
  reg [3:0] queue_head;
  reg [3:0] queue_tail;
  wire queue_pop;

  always @(posedge clk) begin
    if (queue_push) begin
      queue[queue_tail] <= index_group;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count <= 5'd0;
      queue_head  <= 4'd0;
      queue_tail  <= 4'd0;
    end else if (clear) begin
      queue_count <= 5'd0;
      queue_head  <= 4'd0;
      queue_tail  <= 4'd0;
    end else begin
      queue_count <= queue_count + {4'd0, queue_push} - {4'd0, queue_pop};
      if (queue_push) begin
        queue_tail <= queue_tail + 4'd1;
      end
      if (queue_pop) begin
        queue_head <= queue_head + 4'd1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Group lines: read, compare the dictionary, issue the selected rules
  localparam [1:0] G_IDLE = 2'd0;
  localparam [1:0] G_READ = 2'd1;
  localparam [1:0] G_SELECT = 2'd2;
  localparam [1:0] G_ISSUE = 2'd3;

  reg [1:0] group_state;
  reg line_next_valid;
  reg [GROUP_AW-1:0] line_next;
  reg [RG_DICT_N-1:0] line_present;
  reg [RL_RULES_N*RG_DICT_N-1:0] line_masks;
  reg [RC_LEN_W-1:0] line_rules;
  reg [LIST_AW-1:0] line_list;
  reg [RL_RULES_N-1:0] select_left;

  wire [RG_W-1:0] group_entry;
  wire group_wr = tbl_valid && (tbl_id == TBL_RUL_GROUP);

  // Selected rules of the registered line
  reg [RL_RULES_N-1:0] line_select;
  always @* begin
    for (r = 0; r < RL_RULES_N; r = r + 1) begin
      line_select[r] = (r < line_rules) &&
          ((line_masks[r*RG_DICT_N+:RG_DICT_N] & ~line_present) == {RG_DICT_N{1'b0}});
    end
  end

  wire [RL_RULES_N-1:0] issue_pick = select_left & (~select_left + {{(RL_RULES_N - 1) {1'b0}}, 1'b1});
  wire [RL_RULES_N-1:0] select_after = select_left & ~issue_pick;
  reg [RULE_ID_W-1:0] pick_rule;
  always @* begin
    pick_rule = {RULE_ID_W{1'b0}};
    for (p = 0; p < RL_RULES_N; p = p + 1) begin
      if (issue_pick[p]) begin
        pick_rule = list_entry[p*RULE_ID_W+:RULE_ID_W];
      end
    end
  end

  // A line that finishes starts the next one in the same cycle: its chain first, then the queue
  wire line_finish = fire && (((group_state == G_SELECT) && (line_select == {RL_RULES_N{1'b0}})) ||
      ((group_state == G_ISSUE) && (select_after == {RL_RULES_N{1'b0}})));
  wire line_start = (line_finish || (fire && (group_state == G_IDLE))) &&
      (line_next_valid || (queue_count != 5'd0));
  assign queue_pop = line_start && !line_next_valid;
  wire [GROUP_AW-1:0] line_addr = line_next_valid ? line_next : queue[queue_head][GROUP_AW-1:0];

  mw_ram_1r1w #(
      .WIDTH (RG_W),
      .DEPTH (GROUPS),
      .ADDR_W(GROUP_AW)
  ) u_group_ram (
      .clk    (clk),
      .rd_en  (line_start),
      .rd_addr(line_addr),
      .rd_data(group_entry),
      .wr_en  (group_wr),
      .wr_addr(tbl_addr[GROUP_AW-1:0]),
      .wr_data(tbl_data[RG_W-1:0])
  );

  // Companions past the line's count are never present
  reg [RG_DICT_N-1:0] dict_used;
  always @* begin
    for (d = 0; d < RG_DICT_N; d = d + 1) begin
      dict_used[d] = (d < group_entry[RG_DICT_CNT_LSB+:4]);
    end
  end

  assign dict = group_entry[RG_DICT_LSB+:RG_DICT_N*CONTENT_ID_W];
  assign group_check = fire && (group_state == G_READ);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_state <= G_IDLE;
      line_next_valid <= 1'b0;
      line_next <= {GROUP_AW{1'b0}};
      select_left <= {RL_RULES_N{1'b0}};
    end else if (clear) begin
      group_state <= G_IDLE;
      line_next_valid <= 1'b0;
    end else if (fire) begin
      case (group_state)
        G_READ: begin
          group_state <= G_SELECT;
          line_next_valid <= group_entry[RG_NEXT_VALID_LSB];
          line_next <= group_entry[RG_NEXT_LSB+:GROUP_AW];
        end
        G_SELECT: begin
          select_left <= line_select;
          if (line_select != {RL_RULES_N{1'b0}}) begin
            group_state <= G_ISSUE;
          end else begin
            group_state <= line_start ? G_READ : G_IDLE;
            line_next_valid <= line_next_valid && !line_start;
          end
        end
        G_ISSUE: begin
          select_left <= select_after;
          if (select_after == {RL_RULES_N{1'b0}}) begin
            group_state <= line_start ? G_READ : G_IDLE;
            line_next_valid <= line_next_valid && !line_start;
          end
        end
        default: begin
          if (line_start) begin
            group_state <= G_READ;
            line_next_valid <= 1'b0;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (fire && (group_state == G_READ)) begin
      line_present <= dict_present & dict_used;
      line_masks <= group_entry[RG_MASK_LSB+:RL_RULES_N*RG_DICT_N];
      line_rules <= group_entry[RG_RULES_LSB+:RC_LEN_W];
      line_list <= group_entry[RG_LIST_LSB+:LIST_AW];
    end
  end

  assign list_rd = fire && (group_state == G_SELECT) && (line_select != {RL_RULES_N{1'b0}});
  assign list_addr = line_list;
  assign issue = fire && (group_state == G_ISSUE);
  assign issue_rule = pick_rule;

  // Done once the walk, the queue and the lines are finished
  assign done = active && walk_loaded && (walk_left == {HDR_LIST_N{1'b0}}) && !index_pending &&
      (queue_count == 5'd0) && (group_state == G_IDLE) && !line_next_valid;

endmodule
