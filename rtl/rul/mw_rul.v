// Rule processor
//
// Each content event reads its content's entry and rule list, then issues one rule check a
// cycle against the flow's header list and matched set. The packet's list and set sit in a
// working copy (mw_rul_work) that START, FILL and EVICT load from the slot RAMs and a good END
// writes back. The END leaves with the packet's rule results, and an EVICT carries our slice
// out and writes the set's changed lines to DRAM.
module mw_rul (
    clk,
    rst_n,
    up_valid,
    up_ready,
    up_ctl_valid,
    up_type,
    up_slot,
    up_flow,
    up_tag,
    up_data,
    up_lane_valid,
    up_lane,
    dn_valid,
    dn_ready,
    dn_type,
    dn_slot,
    dn_flow,
    dn_tag,
    dn_data,
    stg_valid,
    stg_handler,
    stg_line,
    stg_data,
    stage_done_valid,
    stage_done_handler,
    mem_rd_valid,
    mem_rd_ready,
    mem_rd_addr,
    mem_rd_len,
    mem_rd_tag,
    mem_rdat_valid,
    mem_rdat_data,
    mem_rdat_tag,
    mem_rdat_last,
    mem_rdat_err,
    mem_rdat_free,
    mem_wr_valid,
    mem_wr_ready,
    mem_wr_addr,
    mem_wr_len,
    mem_wr_tag,
    mem_wdat_valid,
    mem_wdat_ready,
    mem_wdat_data,
    mem_wdat_last,
    mem_b_valid,
    mem_b_tag,
    mem_b_err,
    set_base,
    tbl_valid,
    tbl_id,
    tbl_bank,
    tbl_addr,
    tbl_data,
    init_done,
    evt
);
  parameter integer SLOTS = 8192;
  parameter integer HANDLERS = 64;
  parameter integer CONTENTS = 16384;
  parameter integer RULES = 32768;
  parameter integer LISTS = 32768;
  parameter integer MOD_BLOCKS = 4096;
  parameter integer BUCKETS = 8192;
  parameter integer GROUPS = 8192;

  `include "mw_stream.vh"
  `include "mw_ctx.vh"
  `include "mw_tbl.vh"
  `include "mw_mem_if.vh"
  `include "mw_rul_defs.vh"

  input wire clk;
  input wire rst_n;

  // Records and content events from mw_ver
  input wire up_valid;
  output wire up_ready;
  input wire up_ctl_valid;
  input wire [REC_TYPE_W-1:0] up_type;
  input wire [REC_SLOT_W-1:0] up_slot;
  input wire [REC_FLOW_W-1:0] up_flow;
  input wire [REC_TAG_W-1:0] up_tag;
  input wire [REC_DATA_W-1:0] up_data;
  input wire up_lane_valid;
  input wire [MT_W-1:0] up_lane;

  // Records to mw_vdt
  output wire dn_valid;
  input wire dn_ready;
  output wire [REC_TYPE_W-1:0] dn_type;
  output wire [REC_SLOT_W-1:0] dn_slot;
  output wire [REC_FLOW_W-1:0] dn_flow;
  output wire [REC_TAG_W-1:0] dn_tag;
  output wire [REC_DATA_W-1:0] dn_data;

  // Matched-set lines from mw_flw
  input wire stg_valid;
  input wire [1:0] stg_line;
  /* verilator lint_off UNUSEDSIGNAL */
  // A line carries 8 entries of 46 bits, the upper 144 bits are zero. Fewer handlers than
  // 64 leave the upper handler bits unused.
  input wire [5:0] stg_handler;
  input wire [DRAM_DATA_W-1:0] stg_data;
  output reg stage_done_valid;
  output reg [5:0] stage_done_handler;
  /* verilator lint_on UNUSEDSIGNAL */

  // DRAM client
  output wire mem_rd_valid;
  output wire [DRAM_ADDR_W-1:0] mem_rd_addr;
  output wire [MEM_LEN_W-1:0] mem_rd_len;
  output wire [MEM_TAG_W-1:0] mem_rd_tag;
  output wire mem_rdat_free;
  /* verilator lint_off UNUSEDSIGNAL */
  // We never read DRAM (mw_flw reads the set lines at a miss), and write errors are
  // counted by mw_mem
  input wire mem_rd_ready;
  input wire mem_rdat_valid;
  input wire [DRAM_DATA_W-1:0] mem_rdat_data;
  input wire [MEM_TAG_W-1:0] mem_rdat_tag;
  input wire mem_rdat_last;
  input wire mem_rdat_err;
  input wire mem_b_valid;
  input wire [MEM_TAG_W-1:0] mem_b_tag;
  input wire mem_b_err;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire mem_wr_valid;
  input wire mem_wr_ready;
  output wire [DRAM_ADDR_W-1:0] mem_wr_addr;
  output wire [MEM_LEN_W-1:0] mem_wr_len;
  output wire [MEM_TAG_W-1:0] mem_wr_tag;
  output wire mem_wdat_valid;
  input wire mem_wdat_ready;
  output wire [DRAM_DATA_W-1:0] mem_wdat_data;
  output wire mem_wdat_last;

  input wire [DRAM_ADDR_W-1:0] set_base;

  // Table writes
  input wire tbl_valid;
  input wire [TBL_ID_W-1:0] tbl_id;
  input wire tbl_bank;
  /* verilator lint_off UNUSEDSIGNAL */
  // Entries are narrower than the bus, addresses shorter than its field
  input wire [TBL_ADDR_W-1:0] tbl_addr;
  input wire [TBL_DATA_W-1:0] tbl_data;
  /* verilator lint_on UNUSEDSIGNAL */

  output wire init_done;
  output reg [7:0] evt;

  localparam integer SLOT_AW = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam integer HND_AW = (HANDLERS > 1) ? $clog2(HANDLERS) : 1;
  localparam integer CID_AW = $clog2(CONTENTS);
  localparam integer RID_AW = $clog2(RULES);
  localparam integer LIST_AW = $clog2(LISTS);
  localparam integer MOD_AW = $clog2(MOD_BLOCKS);
  localparam integer OCC = SET_ENTRIES + 1;
  localparam integer END_W = MT_W - MT_END_OFF_LSB;
  localparam integer SLOTS_LAST = SLOTS - 1;
  localparam [SLOT_AW-1:0] SLOT_LAST = SLOTS_LAST[SLOT_AW-1:0];
  localparam [7:0] PROTO_UDP = 8'd17;
  localparam [RC_LEN_W-1:0] LIST_MAX = RL_RULES_N[RC_LEN_W-1:0];
  localparam integer SCAN_LEN_W = ST_STREAM_OFF_LSB - ST_SCAN_LEN_LSB;
  localparam integer STREAM_W = ST_NEWFLOW_LSB - ST_STREAM_OFF_LSB;

  genvar g;

  // ---------------------------------------------------------------------------
  // Slice sweep after reset
  reg init_busy;
  reg [SLOT_AW-1:0] init_slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_busy <= 1'b1;
      init_slot <= {SLOT_AW{1'b0}};
    end else if (init_busy) begin
      init_slot <= init_slot + {{(SLOT_AW - 1) {1'b0}}, 1'b1};
      if (init_slot == SLOT_LAST) begin
        init_busy <= 1'b0;
      end
    end
  end

  assign init_done = !init_busy;

  // ---------------------------------------------------------------------------
  // Stage registers
  reg s1_valid;
  reg s1_ctl;
  reg [REC_TYPE_W-1:0] s1_type;
  reg [REC_SLOT_W-1:0] s1_slot;
  reg [REC_FLOW_W-1:0] s1_flow;
  reg [REC_TAG_W-1:0] s1_tag;
  reg [REC_DATA_W-1:0] s1_data;
  reg s1_lane_valid;
  reg [MT_W-1:0] s1_lane;
  reg s1_bank;

  reg s2_valid;
  reg s2_ctl;
  reg [REC_TYPE_W-1:0] s2_type;
  reg [REC_SLOT_W-1:0] s2_slot;
  reg [REC_FLOW_W-1:0] s2_flow;
  reg [REC_TAG_W-1:0] s2_tag;
  reg [REC_DATA_W-1:0] s2_data;
  reg s2_lane_valid;
  reg [MT_W-1:0] s2_lane;
  reg s2_bank;
  reg [RC_LEN_W-1:0] s2_len;
  reg [RC_KEEP_W-1:0] s2_keep;
  reg s2_hdr_valid;
  reg [HDR_ID_W-1:0] s2_hdr;
  reg s2_limit_valid;
  reg [RC_LIMIT_W-1:0] s2_limit;
  reg s2_shared;
  reg [3:0] s2_index;
  reg s2_ops_done;
  reg s2_forward;

  reg s3_rec;
  reg [REC_TYPE_W-1:0] s3_type;
  reg [REC_SLOT_W-1:0] s3_slot;
  reg [REC_FLOW_W-1:0] s3_flow;
  reg [REC_TAG_W-1:0] s3_tag;
  reg [REC_DATA_W-1:0] s3_data;
  reg s3_set_ovf;
  reg s3_took_list;
  reg s4_took_list;
  reg rul_took_list;
  reg s3_check;
  reg [RULE_ID_W-1:0] s3_rule;
  reg [CONTENT_ID_W-1:0] s3_content;
  reg [END_W-1:0] s3_end;
  reg s3_past;

  reg s4_rec;
  reg [REC_TYPE_W-1:0] s4_type;
  reg [REC_SLOT_W-1:0] s4_slot;
  reg [REC_FLOW_W-1:0] s4_flow;
  reg [REC_TAG_W-1:0] s4_tag;
  reg [REC_DATA_W-1:0] s4_data;
  reg s4_set_ovf;
  reg s4_check;
  reg s4_hdr_hit;
  reg [RR_CONTENTS_N*OCC-1:0] s4_hits;
  reg [OCC*END_W-1:0] s4_ends;
  reg s4_past;
  reg [3:0] s4_cnt;
  reg s4_mod_valid;
  reg [RULE_ID_W-1:0] s4_rule;
  reg [ACT_W-1:0] s4_act;

  // Stage moves. s3 and s4 move together whenever the output skid buffer has room and no
  // modifier check holds s4. Both are registers, so up_ready never waits on dn_ready in the
  // same cycle.
  wire out_ready;
  wire mod_hold;
  wire out_move = out_ready && !mod_hold;
  wire s2_ops;
  wire s2_issue;
  wire s2_list_issue;
  wire s2_leave;
  wire s2_free = !s2_valid || s2_leave;
  wire s1_move = s1_valid && s2_free;

  assign up_ready = init_done && (!s1_valid || s2_free);
  wire up_accept = up_valid && up_ready;

  // ---------------------------------------------------------------------------
  // s0: content entry read in the packet's bank
  reg  pkt_bank;
  wire up_start = up_ctl_valid && (up_type == REC_START);
  wire up_bank = up_start ? up_data[ST_EPOCH_LSB] : pkt_bank;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pkt_bank <= 1'b0;
    end else if (up_accept && up_start) begin
      pkt_bank <= up_data[ST_EPOCH_LSB];
    end
  end

  wire content_wr = tbl_valid && (tbl_id == TBL_RUL_CONTENT);
  wire [RC_W-1:0] content_entry;

  mw_ram_1r1w #(
      .WIDTH (RC_W),
      .DEPTH (2 * CONTENTS),
      .ADDR_W(CID_AW + 1)
  ) u_content_ram (
      .clk    (clk),
      .rd_en  (up_accept && up_lane_valid),
      .rd_addr({up_bank, up_lane[MT_CONTENT_LSB+:CID_AW]}),
      .rd_data(content_entry),
      .wr_en  (content_wr),
      .wr_addr({tbl_bank, tbl_addr[CID_AW-1:0]}),
      .wr_data(tbl_data[RC_W-1:0])
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_ctl <= 1'b0;
      s1_lane_valid <= 1'b0;
    end else if (up_accept) begin
      s1_valid <= 1'b1;
      s1_ctl <= up_ctl_valid;
      s1_lane_valid <= up_lane_valid;
    end else if (s1_move) begin
      s1_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (up_accept) begin
      s1_type <= up_type;
      s1_slot <= up_slot;
      s1_flow <= up_flow;
      s1_tag  <= up_tag;
      s1_data <= up_data;
      s1_lane <= up_lane;
      s1_bank <= up_bank;
    end
  end

  // ---------------------------------------------------------------------------
  // s1: rule list read, slot and staging reads
  wire s1_start = s1_ctl && (s1_type == REC_START);
  wire s1_evict = s1_ctl && (s1_type == REC_EVICT);
  wire s1_fill = s1_ctl && (s1_type == REC_FILL);

  wire list_wr = tbl_valid && (tbl_id == TBL_RUL_LIST);
  wire [RL_W-1:0] list_entry;
  wire list_next_rd;
  wire shared_list_rd;
  wire [LIST_AW-1:0] shared_list_addr;

  mw_ram_1r1w #(
      .WIDTH (RL_W),
      .DEPTH (LISTS),
      .ADDR_W(LIST_AW)
  ) u_list_ram (
      .clk(clk),
      .rd_en((s1_move && s1_lane_valid) || list_next_rd || shared_list_rd),
      .rd_addr(shared_list_rd ? shared_list_addr : list_next_rd ? list_entry[RL_NEXT_LSB+:LIST_AW] :
          content_entry[RC_LIST_LSB+:LIST_AW]),
      .rd_data(list_entry),
      .wr_en(list_wr),
      .wr_addr(tbl_addr[LIST_AW-1:0]),
      .wr_data(tbl_data[RL_W-1:0])
  );

  // Slot RAMs: the slice and four set lines, all written together
  wire slot_rd = s1_move && (s1_start || s1_evict);
  wire [SLOT_AW-1:0] slot_rd_addr = s1_slot[SLOT_AW-1:0];
  wire slot_wr;
  wire [SLOT_AW-1:0] slot_wr_addr;
  wire [RUL_SLICE_W-1:0] slot_wr_slice;
  wire [RUL_SET_W-1:0] slot_wr_set;
  wire [RUL_SLICE_W-1:0] ram_slice;
  wire [RUL_SET_W-1:0] ram_set;

  mw_ram_1r1w #(
      .WIDTH (RUL_SLICE_W),
      .DEPTH (SLOTS),
      .ADDR_W(SLOT_AW)
  ) u_slice_ram (
      .clk    (clk),
      .rd_en  (slot_rd),
      .rd_addr(slot_rd_addr),
      .rd_data(ram_slice),
      .wr_en  (slot_wr),
      .wr_addr(slot_wr_addr),
      .wr_data(slot_wr_slice)
  );

  wire [RUL_SET_W-1:0] staged_set;

  generate
    for (g = 0; g < RUL_SET_LINES; g = g + 1) begin : g_line
      localparam [1:0] LINE_ID = g;

      mw_ram_1r1w #(
          .WIDTH (RUL_LINE_W),
          .DEPTH (SLOTS),
          .ADDR_W(SLOT_AW)
      ) u_set_ram (
          .clk    (clk),
          .rd_en  (slot_rd),
          .rd_addr(slot_rd_addr),
          .rd_data(ram_set[g*RUL_LINE_W+:RUL_LINE_W]),
          .wr_en  (slot_wr && !init_busy),
          .wr_addr(slot_wr_addr),
          .wr_data(slot_wr_set[g*RUL_LINE_W+:RUL_LINE_W])
      );

      mw_ram_1r1w #(
          .WIDTH (RUL_LINE_W),
          .DEPTH (HANDLERS),
          .ADDR_W(HND_AW)
      ) u_stage_ram (
          .clk    (clk),
          .rd_en  (s1_move && s1_fill),
          .rd_addr(s1_tag[HND_AW-1:0]),
          .rd_data(staged_set[g*RUL_LINE_W+:RUL_LINE_W]),
          .wr_en  (stg_valid && (stg_line == LINE_ID)),
          .wr_addr(stg_handler[HND_AW-1:0]),
          .wr_data(stg_data[RUL_LINE_W-1:0])
      );
    end
  endgenerate

  // A read in the cycle of a write to the same slot returns the old image, so we take the
  // working copy instead, which holds exactly what was written.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
      s2_ctl <= 1'b0;
      s2_lane_valid <= 1'b0;
      s2_index <= 4'd0;
      s2_ops_done <= 1'b0;
      s2_forward <= 1'b0;
    end else if (s1_move) begin
      s2_valid <= 1'b1;
      s2_ctl <= s1_ctl;
      s2_lane_valid <= s1_lane_valid;
      s2_index <= 4'd0;
      s2_ops_done <= 1'b0;
      s2_forward <= slot_rd && slot_wr && (slot_wr_addr == slot_rd_addr);
    end else if (s2_leave) begin
      s2_valid <= 1'b0;
      s2_ctl <= 1'b0;
      s2_lane_valid <= 1'b0;
    end else if (s2_valid) begin
      if (list_next_rd) begin
        s2_index <= 4'd0;
      end else if (s2_list_issue) begin
        s2_index <= s2_index + 4'd1;
      end
      s2_ops_done <= s2_ops_done || s2_ops;
    end
  end

  wire [REC_DATA_W-1:0] s2_data_out;

  always @(posedge clk) begin
    if (s1_move) begin
      s2_type <= s1_type;
      s2_slot <= s1_slot;
      s2_flow <= s1_flow;
      s2_tag <= s1_tag;
      s2_data <= s1_data;
      s2_lane <= s1_lane;
      s2_bank <= s1_bank;
      s2_len <= (content_entry[RC_LEN_LSB+:RC_LEN_W] > LIST_MAX) ? LIST_MAX :
          content_entry[RC_LEN_LSB+:RC_LEN_W];
      s2_keep <= content_entry[RC_KEEP_LSB+:RC_KEEP_W];
      s2_hdr_valid <= content_entry[RC_HDR_VALID_LSB];
      s2_hdr <= content_entry[RC_HDR_LSB+:HDR_ID_W];
      s2_limit_valid <= content_entry[RC_LIMIT_VALID_LSB];
      s2_limit <= content_entry[RC_LIMIT_LSB+:RC_LIMIT_W];
      s2_shared <= content_entry[RC_SHARED_LSB];
    end else if (s2_valid) begin
      s2_data <= s2_data_out;
      if (list_next_rd) begin
        s2_len <= (list_entry[RL_NEXT_CNT_LSB+:RC_LEN_W] > LIST_MAX) ? LIST_MAX :
            list_entry[RL_NEXT_CNT_LSB+:RC_LEN_W];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // s2: slot operation, set insert, one rule check a cycle
  wire s2_start = s2_ctl && (s2_type == REC_START);
  wire s2_end = s2_ctl && (s2_type == REC_END);
  wire s2_fill = s2_ctl && (s2_type == REC_FILL);
  wire s2_evict = s2_ctl && (s2_type == REC_EVICT);

  wire wb_idle;
  wire wb_req_busy;
  wire wb_need;

  // A list entry names the next one, read in the cycle of its own last check so the next
  // check follows without a bubble. A shared content has no list and takes its checks from
  // its groups.
  wire shared_issue;
  wire shared_done;
  wire s2_shared_event = s2_lane_valid && s2_shared;
  wire s2_has_check = s2_lane_valid && !s2_shared && (s2_len != {RC_LEN_W{1'b0}});
  wire [RC_LEN_W-1:0] s2_last_index = s2_len - {{(RC_LEN_W - 1) {1'b0}}, 1'b1};
  wire s2_entry_last = ({1'b0, s2_index} == s2_last_index);
  wire s2_next_valid = list_entry[RL_NEXT_VALID_LSB];
  wire s2_last_check = s2_shared_event ? shared_done :
      (!s2_has_check || (s2_entry_last && !s2_next_valid));
  wire s2_evict_block = s2_evict && !s2_ops_done && !wb_idle;
  wire s2_fire = s2_valid && out_move && !s2_evict_block;
  assign s2_ops = s2_fire && !s2_ops_done;
  assign s2_list_issue = s2_fire && s2_has_check;
  assign s2_issue = s2_list_issue || shared_issue;
  assign list_next_rd = s2_list_issue && s2_entry_last && s2_next_valid;

  // An EVICT leaves once its write request is taken, so a later read of the flow's set
  // lines finds the write in flight in mw_mem and waits for it.
  wire s2_evict_wait = s2_evict && (s2_ops ? wb_need : wb_req_busy);
  assign s2_leave = s2_fire && s2_last_check && !s2_evict_wait;

  // START decisions
  wire [ST_FLW_STAT_W-1:0] s2_flw_stat = s2_data[ST_FLW_STAT_LSB+:ST_FLW_STAT_W];
  wire s2_slot_valid = (s2_flw_stat == FLW_HIT) || (s2_flw_stat == FLW_FILLED) ||
      (s2_flw_stat == FLW_NEW);
  wire s2_newflow = s2_data[ST_NEWFLOW_LSB];
  wire s2_epoch_chg = s2_data[ST_EPOCH_CHG_LSB];
  wire s2_udp = (s2_data[ST_PROTO_LSB+:8] == PROTO_UDP);
  wire [RUL_SLICE_W-1:0] base_slice;
  wire [RUL_SET_W-1:0] base_set;
  wire take_list = !base_slice[SL_LISTED_LSB] || s2_newflow || s2_epoch_chg;
  wire reset_set = s2_data[ST_TRO_DISC_LSB] || s2_udp || s2_newflow || s2_epoch_chg;

  // Stream offset bits. A START sees a wrap that an uncommitted packet crossed through high,
  // so a bad END at the wrap does not hide it. Packets that scan nothing carry stream offset 0
  // and must leave both bits alone.
  wire [STREAM_W-1:0] s2_stream_off = s2_data[ST_STREAM_OFF_LSB+:STREAM_W];
  wire [SCAN_LEN_W-1:0] s2_scan_len = s2_data[ST_SCAN_LEN_LSB+:SCAN_LEN_W];
  wire s2_scanned = (s2_scan_len != {SCAN_LEN_W{1'b0}});
  wire start_keep_stream = s2_slot_valid && !s2_newflow;
  wire start_high = start_keep_stream && base_slice[SL_HIGH_LSB];
  wire start_wrapped = start_keep_stream && (base_slice[SL_WRAPPED_LSB] ||
      (s2_scanned && base_slice[SL_HIGH_LSB] && !s2_stream_off[STREAM_W-1]));

  reg pkt_wrapped;
  reg pkt_high;
  reg [STREAM_W-1:0] pkt_stream_off;
  reg [STREAM_W:0] pkt_stream_next;
  reg pkt_scanned;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pkt_wrapped <= 1'b0;
      pkt_high <= 1'b0;
      pkt_stream_off <= {STREAM_W{1'b0}};
      pkt_stream_next <= {(STREAM_W + 1) {1'b0}};
      pkt_scanned <= 1'b0;
    end else if (s2_ops && s2_start) begin
      pkt_scanned <= s2_scanned;
      pkt_wrapped <= start_wrapped;
      pkt_high <= start_high;
      pkt_stream_off <= s2_stream_off;
      pkt_stream_next <= {1'b0, s2_stream_off} +
          {{(STREAM_W + 1 - SCAN_LEN_W) {1'b0}}, s2_scan_len};
    end
  end

  // An event is past 4 GiB when the flow has wrapped or the packet wrapped before its last byte
  wire s2_start_now = s2_start && !s2_ops_done;
  wire cur_wrapped = s2_start_now ? start_wrapped : pkt_wrapped;
  wire [STREAM_W-1:0] cur_stream_off = s2_start_now ? s2_stream_off : pkt_stream_off;
  wire s2_past = cur_wrapped || (s2_lane[MT_END_OFF_LSB+:END_W] < cur_stream_off);

  // Header list taken by this packet or stream bits changed, reported at a good END so the
  // static beat is written back
  wire s2_end_good = (s2_data[EN_STATUS_LSB+:EN_STATUS_W] == FSTAT_GOOD);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rul_took_list <= 1'b0;
    end else if (s2_ops && s2_start) begin
      rul_took_list <= take_list && s2_slot_valid;
    end
  end

  // FILL image
  wire [CX_SET_CNT_W-1:0] fill_count = s2_data[CX_SET_CNT_LSB+:CX_SET_CNT_W];
  reg  [ RUL_SLICE_W-1:0] fill_slice;
  always @* begin
    fill_slice = {RUL_SLICE_W{1'b0}};
    fill_slice[SL_GROUP_LSB+:GROUP_W] = s2_data[CX_RGROUP_LSB+:GROUP_W];
    fill_slice[SL_HDR_CNT_LSB+:ST_HDR_CNT_W] = s2_data[CX_HDR_CNT_LSB+:ST_HDR_CNT_W];
    fill_slice[SL_HDR_OVF_LSB] = s2_data[CX_HDR_OVF_LSB];
    fill_slice[SL_HDR_IDS_LSB+:ST_HDR_IDS_W] = s2_data[CX_HDR_IDS_LSB+:ST_HDR_IDS_W];
    fill_slice[SL_LISTED_LSB] = s2_data[CX_LISTED_LSB];
    fill_slice[SL_SET_CNT_LSB+:CX_SET_CNT_W] = (fill_count > SET_ENTRIES[CX_SET_CNT_W-1:0]) ?
        SET_ENTRIES[CX_SET_CNT_W-1:0] : fill_count;
    fill_slice[SL_WRAPPED_LSB] = s2_data[CX_RUL_WRAPPED_LSB];
    fill_slice[SL_HIGH_LSB] = s2_data[CX_RUL_HIGH_LSB];
  end

  // Packet in flight
  reg pkt_slot_valid;
  reg [SLOT_AW-1:0] pkt_slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pkt_slot_valid <= 1'b0;
      pkt_slot <= {SLOT_AW{1'b0}};
    end else if (s2_ops && s2_start) begin
      pkt_slot_valid <= s2_slot_valid;
      pkt_slot <= s2_slot[SLOT_AW-1:0];
    end
  end

  wire end_update = s2_end && s2_end_good && pkt_slot_valid && pkt_scanned;
  wire end_stream_change = (pkt_stream_next[STREAM_W] && !pkt_wrapped) ||
      (pkt_stream_next[STREAM_W-1] != pkt_high);

  wire [RUL_SLICE_W-1:0] next_slice;
  wire [RUL_SET_W-1:0] next_set;
  wire next_pkt_ovf;
  wire insert_ovf;
  wire chk_hdr_hit;
  wire [ST_HDR_IDS_W-1:0] work_hdr_ids;
  wire [HDR_LIST_N-1:0] work_hdr_first;
  wire [RG_DICT_N*CONTENT_ID_W-1:0] shared_dict;
  wire [RG_DICT_N-1:0] shared_dict_present;
  wire [RR_CONTENTS_N*OCC-1:0] chk_hits;
  wire [OCC*END_W-1:0] chk_ends;
  /* verilator lint_off UNUSEDSIGNAL */
  // Modifier blocks above MOD_BLOCKS are not stored
  wire [RR_W-1:0] rule_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  mw_rul_work u_work (
      .clk               (clk),
      .rst_n             (rst_n),
      .op_en             (s2_ops),
      .op_start          (s2_start),
      .op_fill           (s2_fill),
      .op_evict          (s2_evict),
      .op_insert         (s2_lane_valid),
      .use_regs          (s2_forward),
      .ram_slice         (ram_slice),
      .ram_set           (ram_set),
      .start_slot_valid  (s2_slot_valid),
      .start_take_list   (take_list),
      .start_reset_set   (reset_set),
      .start_group       (s2_data[ST_HDR_GROUP_LSB+:GROUP_W]),
      .start_hdr_cnt     (s2_data[ST_HDR_CNT_LSB+:ST_HDR_CNT_W]),
      .start_hdr_ovf     (s2_data[ST_HDR_OVF_LSB]),
      .start_hdr_ids     (s2_data[ST_HDR_IDS_LSB+:ST_HDR_IDS_W]),
      .start_wrapped     (start_wrapped),
      .start_high        (start_high),
      .end_update        (end_update),
      .end_wrapped       (pkt_stream_next[STREAM_W]),
      .end_high          (pkt_stream_next[STREAM_W-1]),
      .fill_slice        (fill_slice),
      .fill_set          (staged_set),
      .insert_entry      (s2_lane[SET_ENTRY_W-1:0]),
      .insert_keep       (s2_keep),
      .insert_hdr_valid  (s2_hdr_valid),
      .insert_hdr        (s2_hdr),
      .insert_limit_valid(s2_limit_valid),
      .insert_limit      (s2_limit),
      .insert_past       (s2_past),
      .base_slice        (base_slice),
      .base_set          (base_set),
      .next_slice        (next_slice),
      .next_set          (next_set),
      .next_pkt_ovf      (next_pkt_ovf),
      .insert_ovf        (insert_ovf),
      .chk_content       (s3_content),
      .chk_end           (s3_end),
      .chk_hdr           (rule_entry[RR_HDR_LSB+:HDR_ID_W]),
      .chk_contents      (rule_entry[RR_CONTENTS_LSB+:RR_CONTENTS_N*CONTENT_ID_W]),
      .chk_hdr_hit       (chk_hdr_hit),
      .chk_hits          (chk_hits),
      .chk_ends          (chk_ends),
      .hdr_ids           (work_hdr_ids),
      .hdr_first         (work_hdr_first),
      .dict              (shared_dict),
      .dict_present      (shared_dict_present)
  );

  // Shared-content groups
  wire [RULE_ID_W-1:0] shared_rule;
  wire shared_index_read;
  wire shared_group_check;

  mw_rul_shared #(
      .BUCKETS(BUCKETS),
      .GROUPS (GROUPS),
      .LIST_AW(LIST_AW)
  ) u_shared (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (s1_move),
      .active      (s2_valid && s2_shared_event && s2_ops_done),
      .fire        (s2_fire && s2_shared_event && s2_ops_done),
      .bank        (s2_bank),
      .content     (s2_lane[MT_CONTENT_LSB+:CONTENT_ID_W]),
      .hdr_ids     (work_hdr_ids),
      .hdr_first   (work_hdr_first),
      .dict        (shared_dict),
      .dict_present(shared_dict_present),
      .list_rd     (shared_list_rd),
      .list_addr   (shared_list_addr),
      .list_entry  (list_entry[RL_RULES_N*RULE_ID_W-1:0]),
      .issue       (shared_issue),
      .issue_rule  (shared_rule),
      .done        (shared_done),
      .index_read  (shared_index_read),
      .group_check (shared_group_check),
      .tbl_valid   (tbl_valid),
      .tbl_id      (tbl_id),
      .tbl_bank    (tbl_bank),
      .tbl_addr    (tbl_addr),
      .tbl_data    (tbl_data)
  );

  // Slot writes: sweep, FILL, commit at a good END
  wire s2_good = (s2_data[EN_STATUS_LSB+:EN_STATUS_W] == FSTAT_GOOD);
  wire commit = s2_ops && s2_end && s2_good && pkt_slot_valid;
  wire fill_write = s2_ops && s2_fill;

  // Staged lines taken, so mw_flw may stage for this handler again
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_done_valid   <= 1'b0;
      stage_done_handler <= 6'd0;
    end else begin
      stage_done_valid   <= fill_write && (fill_count != {CX_SET_CNT_W{1'b0}});
      stage_done_handler <= s2_tag[5:0];
    end
  end

  assign slot_wr = init_busy || commit || fill_write;
  assign slot_wr_addr = init_busy ? init_slot : commit ? pkt_slot : s2_slot[SLOT_AW-1:0];
  assign slot_wr_slice = init_busy ? {RUL_SLICE_W{1'b0}} : next_slice;
  assign slot_wr_set = next_set;

  // EVICT: our slice into the record, changed lines to DRAM
  wire [CX_SET_CNT_W-1:0] evict_count = base_slice[SL_SET_CNT_LSB+:CX_SET_CNT_W];
  wire [SL_DIRTY_W-1:0] evict_dirty = base_slice[SL_DIRTY_LSB+:SL_DIRTY_W];
  wire [1:0] evict_last = evict_count[5] ? 2'd3 :
      evict_count[4:3] - {1'b0, (evict_count[2:0] == 3'd0)};
  wire [1:0] evict_first = evict_dirty[0] ? 2'd0 : evict_dirty[1] ? 2'd1 : evict_dirty[2] ? 2'd2 : 2'd3;
  assign wb_need = (evict_count != {CX_SET_CNT_W{1'b0}}) && (evict_dirty != {SL_DIRTY_W{1'b0}}) &&
      (evict_first <= evict_last);
  wire [DRAM_ADDR_W-1:0] evict_addr = set_base +
      {{(DRAM_ADDR_W - REC_FLOW_W - 8) {1'b0}}, s2_flow, evict_first, 6'd0};

  reg [REC_DATA_W-1:0] evict_data;
  always @* begin
    evict_data = s2_data;
    evict_data[CX_RGROUP_LSB+:GROUP_W] = base_slice[SL_GROUP_LSB+:GROUP_W];
    evict_data[CX_HDR_CNT_LSB+:ST_HDR_CNT_W] = base_slice[SL_HDR_CNT_LSB+:ST_HDR_CNT_W];
    evict_data[CX_HDR_OVF_LSB] = base_slice[SL_HDR_OVF_LSB];
    evict_data[CX_HDR_IDS_LSB+:ST_HDR_IDS_W] = base_slice[SL_HDR_IDS_LSB+:ST_HDR_IDS_W];
    evict_data[CX_LISTED_LSB] = base_slice[SL_LISTED_LSB];
    evict_data[CX_SET_CNT_LSB+:CX_SET_CNT_W] = evict_count;
    evict_data[CX_RUL_WRAPPED_LSB] = base_slice[SL_WRAPPED_LSB];
    evict_data[CX_RUL_HIGH_LSB] = base_slice[SL_HIGH_LSB];
  end

  assign s2_data_out = (s2_ops && s2_evict) ? evict_data : s2_data;

  mw_rul_wb u_wb (
      .clk           (clk),
      .rst_n         (rst_n),
      .load          (s2_ops && s2_evict && wb_need),
      .load_addr     (evict_addr),
      .load_first    (evict_first),
      .load_last     (evict_last),
      .load_set      (base_set),
      .idle          (wb_idle),
      .req_busy      (wb_req_busy),
      .mem_wr_valid  (mem_wr_valid),
      .mem_wr_ready  (mem_wr_ready),
      .mem_wr_addr   (mem_wr_addr),
      .mem_wr_len    (mem_wr_len),
      .mem_wr_tag    (mem_wr_tag),
      .mem_wdat_valid(mem_wdat_valid),
      .mem_wdat_ready(mem_wdat_ready),
      .mem_wdat_data (mem_wdat_data),
      .mem_wdat_last (mem_wdat_last)
  );

  // Rule read for the check issued this cycle
  wire rule_wr = tbl_valid && (tbl_id == TBL_RUL_RULE);
  wire [RULE_ID_W-1:0] issue_rule = s2_shared_event ? shared_rule :
      list_entry[s2_index*RULE_ID_W+:RULE_ID_W];

  mw_ram_1r1w #(
      .WIDTH (RR_W),
      .DEPTH (2 * RULES),
      .ADDR_W(RID_AW + 1)
  ) u_rule_ram (
      .clk    (clk),
      .rd_en  (s2_issue),
      .rd_addr({s2_bank, issue_rule[RID_AW-1:0]}),
      .rd_data(rule_entry),
      .wr_en  (rule_wr),
      .wr_addr({tbl_bank, tbl_addr[RID_AW-1:0]}),
      .wr_data(tbl_data[RR_W-1:0])
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_rec   <= 1'b0;
      s3_check <= 1'b0;
    end else if (out_move) begin
      s3_rec   <= s2_leave && s2_ctl;
      s3_check <= s2_issue;
    end
  end

  always @(posedge clk) begin
    if (out_move) begin
      s3_type <= s2_type;
      s3_slot <= s2_slot;
      s3_flow <= s2_flow;
      s3_tag <= s2_tag;
      s3_data <= s2_data_out;
      s3_set_ovf <= next_pkt_ovf;
      s3_took_list <= s2_end && s2_end_good && (rul_took_list || (end_update && end_stream_change));
      s3_rule <= issue_rule;
      s3_content <= s2_lane[MT_CONTENT_LSB+:CONTENT_ID_W];
      s3_end <= s2_lane[MT_END_OFF_LSB+:END_W];
      s3_past <= s2_past;
    end
  end

  // ---------------------------------------------------------------------------
  // s3: header and content compares, registered for s4. A rule with modifiers reads its
  // eight modifier entries here.
  wire [RR_CNT_W-1:0] s3_cnt = (rule_entry[RR_CNT_LSB+:RR_CNT_W] > RR_CONTENTS_N[RR_CNT_W-1:0]) ?
      RR_CONTENTS_N[RR_CNT_W-1:0] : rule_entry[RR_CNT_LSB+:RR_CNT_W];
  wire s3_mod_valid = rule_entry[RR_MOD_VALID_LSB];
  wire mod_rd = out_move && s3_check && s3_mod_valid;
  wire mod_wr = tbl_valid && (tbl_id == TBL_RUL_MOD);
  wire [RR_CONTENTS_N*RM_W-1:0] mod_data;

  generate
    for (g = 0; g < RR_CONTENTS_N; g = g + 1) begin : g_mod
      localparam [2:0] MOD_SLOT = g;

      mw_ram_1r1w #(
          .WIDTH (RM_W),
          .DEPTH (MOD_BLOCKS),
          .ADDR_W(MOD_AW)
      ) u_mod_ram (
          .clk    (clk),
          .rd_en  (mod_rd),
          .rd_addr(rule_entry[RR_MOD_LSB+:MOD_AW]),
          .rd_data(mod_data[g*RM_W+:RM_W]),
          .wr_en  (mod_wr && (tbl_addr[2:0] == MOD_SLOT)),
          .wr_addr(tbl_addr[3+:MOD_AW]),
          .wr_data(tbl_data[RM_W-1:0])
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_rec   <= 1'b0;
      s4_check <= 1'b0;
    end else if (out_move) begin
      s4_rec   <= s3_rec;
      s4_check <= s3_check;
    end
  end

  always @(posedge clk) begin
    if (out_move) begin
      s4_type <= s3_type;
      s4_slot <= s3_slot;
      s4_flow <= s3_flow;
      s4_tag <= s3_tag;
      s4_data <= s3_data;
      s4_set_ovf <= s3_set_ovf;
      s4_took_list <= s3_took_list;
      s4_rule <= s3_rule;
      s4_act <= rule_entry[RR_ACT_LSB+:ACT_W];
      s4_hdr_hit <= chk_hdr_hit;
      s4_hits <= chk_hits;
      s4_cnt <= s3_cnt;
      s4_mod_valid <= s3_mod_valid;
    end
    if (mod_rd) begin
      s4_ends <= chk_ends;
      s4_past <= s3_past;
    end
  end

  // ---------------------------------------------------------------------------
  // s4: check result. A listed rule without contents never matches.
  reg s4_present;
  integer c;
  always @* begin
    s4_present = 1'b1;
    for (c = 0; c < RR_CONTENTS_N; c = c + 1) begin
      if ((c < s4_cnt) && (s4_hits[c*OCC+:OCC] == {OCC{1'b0}})) begin
        s4_present = 1'b0;
      end
    end
  end

  wire s4_mod_check = s4_check && s4_mod_valid;
  wire mod_done;
  wire mod_pass;

  mw_rul_mod u_mod (
      .clk        (clk),
      .rst_n      (rst_n),
      .check_valid(s4_mod_check),
      .move       (out_move),
      .mod_data   (mod_data),
      .hits       (s4_hits),
      .ends       (s4_ends),
      .past       (s4_past),
      .count      (s4_cnt),
      .done       (mod_done),
      .pass       (mod_pass)
  );

  assign mod_hold = s4_mod_check && !mod_done;
  wire s4_match = s4_check && s4_hdr_hit && (s4_cnt != {RR_CNT_W{1'b0}}) &&
      (s4_mod_valid ? mod_pass : s4_present);

  // ---------------------------------------------------------------------------
  // s4: packet results
  wire s4_end = s4_rec && (s4_type == REC_END);
  wire merge_valid;
  wire [1:0] merge_verdict;
  wire [RULE_ID_W-1:0] merge_rule;
  wire merge_alert;
  wire [RULE_ID_W-1:0] merge_alert_rule;
  wire merge_mirror;

  mw_rul_result u_result (
      .clk       (clk),
      .rst_n     (rst_n),
      .move      (out_move),
      .packet_end(s4_end),
      .match     (s4_match),
      .match_rule(s4_rule),
      .match_act (s4_act),
      .valid     (merge_valid),
      .verdict   (merge_verdict),
      .rule      (merge_rule),
      .alert     (merge_alert),
      .alert_rule(merge_alert_rule),
      .mirror    (merge_mirror)
  );

  reg [REC_DATA_W-1:0] end_data;
  always @* begin
    end_data = s4_data;
    end_data[EN_RUL_ACT_LSB+:ACT_W] = {merge_mirror, merge_alert, merge_verdict};
    end_data[EN_RUL_RULE_LSB+:RULE_ID_W] = merge_rule;
    end_data[EN_RUL_VALID_LSB] = merge_valid;
    end_data[EN_RUL_SET_OVF_LSB] = s4_set_ovf;
    end_data[EN_RUL_STATIC_LSB] = s4_took_list;
    end_data[EN_RUL_ALERT_VALID_LSB] = merge_alert;
    end_data[EN_RUL_ALERT_RULE_LSB+:RULE_ID_W] = merge_alert_rule;
  end

  // ---------------------------------------------------------------------------
  // Output
  localparam integer OUT_W = REC_TYPE_W + REC_SLOT_W + REC_FLOW_W + REC_TAG_W + REC_DATA_W;

  mw_skid #(
      .WIDTH(OUT_W)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s4_rec && !mod_hold),
      .in_ready (out_ready),
      .in_data  ({s4_type, s4_slot, s4_flow, s4_tag, s4_end ? end_data : s4_data}),
      .out_valid(dn_valid),
      .out_ready(dn_ready),
      .out_data ({dn_type, dn_slot, dn_flow, dn_tag, dn_data})
  );

  assign mem_rd_valid = 1'b0;
  assign mem_rd_addr = {DRAM_ADDR_W{1'b0}};
  assign mem_rd_len = {MEM_LEN_W{1'b0}};
  assign mem_rd_tag = {MEM_TAG_W{1'b0}};
  assign mem_rdat_free = 1'b0;

  // ---------------------------------------------------------------------------
  // Events: content events, rule checks, rule matches, set overflows, checks with modifiers,
  // list entries read after the first, shared index reads, group lines checked
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt <= 8'd0;
    end else begin
      evt[0] <= s2_ops && s2_lane_valid;
      evt[1] <= out_move && s4_check;
      evt[2] <= out_move && s4_match;
      evt[3] <= s2_ops && insert_ovf;
      evt[4] <= out_move && s4_mod_check;
      evt[5] <= list_next_rd;
      evt[6] <= shared_index_read;
      evt[7] <= shared_group_check;
    end
  end

endmodule
