// Working copy of one slot's rule state: header list, matched set, rule checks
//
// The packet in flight keeps its flow's header list and matched set in flops, so a rule
// check compares every set entry in parallel. START, FILL and EVICT load the copy, content
// events append to it, and the caller writes the image back to the slot RAMs.
module mw_rul_work (
    clk,
    rst_n,
    op_en,
    op_start,
    op_fill,
    op_evict,
    op_insert,
    use_regs,
    ram_slice,
    ram_set,
    start_slot_valid,
    start_take_list,
    start_reset_set,
    start_group,
    start_hdr_cnt,
    start_hdr_ovf,
    start_hdr_ids,
    start_wrapped,
    start_high,
    end_update,
    end_wrapped,
    end_high,
    fill_slice,
    fill_set,
    insert_entry,
    insert_keep,
    insert_hdr_valid,
    insert_hdr,
    insert_limit_valid,
    insert_limit,
    insert_past,
    base_slice,
    base_set,
    next_slice,
    next_set,
    next_pkt_ovf,
    insert_ovf,
    chk_content,
    chk_end,
    chk_hdr,
    chk_contents,
    chk_hdr_hit,
    chk_hits,
    chk_ends,
    hdr_ids,
    hdr_first,
    dict,
    dict_present
);
  `include "mw_stream.vh"
  `include "mw_ctx.vh"
  `include "mw_tbl.vh"
  `include "mw_mem_if.vh"
  `include "mw_rul_defs.vh"

  input wire clk;
  input wire rst_n;

  // One operation per beat: a control record, then its lane event
  input wire op_en;
  input wire op_start;
  input wire op_fill;
  input wire op_evict;
  input wire op_insert;
  input wire use_regs;
  input wire [RUL_SLICE_W-1:0] ram_slice;
  input wire [RUL_SET_W-1:0] ram_set;

  // START fields
  input wire start_slot_valid;
  input wire start_take_list;
  input wire start_reset_set;
  input wire [GROUP_W-1:0] start_group;
  input wire [ST_HDR_CNT_W-1:0] start_hdr_cnt;
  input wire start_hdr_ovf;
  input wire [ST_HDR_IDS_W-1:0] start_hdr_ids;
  input wire start_wrapped;
  input wire start_high;

  // Stream bits at a good END
  input wire end_update;
  input wire end_wrapped;
  input wire end_high;

  // FILL image
  input wire [RUL_SLICE_W-1:0] fill_slice;
  input wire [RUL_SET_W-1:0] fill_set;

  // Content event and its content's keep fields
  input wire [SET_ENTRY_W-1:0] insert_entry;
  input wire [RC_KEEP_W-1:0] insert_keep;
  input wire insert_hdr_valid;
  input wire [HDR_ID_W-1:0] insert_hdr;
  input wire insert_limit_valid;
  input wire [RC_LIMIT_W-1:0] insert_limit;
  input wire insert_past;

  // Images for EVICT and write-back
  output wire [RUL_SLICE_W-1:0] base_slice;
  output wire [RUL_SET_W-1:0] base_set;
  output wire [RUL_SLICE_W-1:0] next_slice;
  output wire [RUL_SET_W-1:0] next_set;
  output wire next_pkt_ovf;
  output wire insert_ovf;

  // Rule check: per content of the rule, the occurrences that hold it (the event is the last)
  input wire [CONTENT_ID_W-1:0] chk_content;
  input wire [MT_W-MT_END_OFF_LSB-1:0] chk_end;
  input wire [HDR_ID_W-1:0] chk_hdr;
  input wire [RR_CONTENTS_N*CONTENT_ID_W-1:0] chk_contents;
  output wire chk_hdr_hit;
  output reg [RR_CONTENTS_N*(SET_ENTRIES+1)-1:0] chk_hits;
  output reg [(SET_ENTRIES+1)*(MT_W-MT_END_OFF_LSB)-1:0] chk_ends;

  // Header list for the shared walk, each ID once, and a group line's dictionary lookup
  output wire [ST_HDR_IDS_W-1:0] hdr_ids;
  output reg [HDR_LIST_N-1:0] hdr_first;
  input wire [RG_DICT_N*CONTENT_ID_W-1:0] dict;
  output reg [RG_DICT_N-1:0] dict_present;

  integer i;
  integer j;
  integer k;
  integer m;
  integer n;
  integer e;
  integer h;
  integer u;
  integer d;
  integer q;
  integer p;
  integer t;

  // Working copy
  reg [RUL_SLICE_W-1:0] work_slice;
  reg [RUL_SET_W-1:0] work_set;
  reg [SET_ENTRIES-1:0] work_valid;
  reg [HDR_LIST_N-1:0] work_hdr_valid;
  reg work_pkt_ovf;

  // Entry and list masks from counts
  function [SET_ENTRIES-1:0] set_mask;
    input [CX_SET_CNT_W-1:0] count;
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < SET_ENTRIES; bit_index = bit_index + 1) begin
        set_mask[bit_index] = (bit_index < count);
      end
    end
  endfunction

  function [HDR_LIST_N-1:0] hdr_mask;
    input [ST_HDR_CNT_W-1:0] count;
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < HDR_LIST_N; bit_index = bit_index + 1) begin
        hdr_mask[bit_index] = (bit_index < count);
      end
    end
  endfunction

  // Image before this beat: our own copy when the slot was just written, else the RAM
  assign base_slice = use_regs ? work_slice : ram_slice;
  assign base_set   = use_regs ? work_set : ram_set;

  // Counts above the limits are taken as the limits
  wire [ST_HDR_CNT_W-1:0] start_hdr_limited = (start_hdr_cnt > HDR_LIST_N[ST_HDR_CNT_W-1:0]) ?
      HDR_LIST_N[ST_HDR_CNT_W-1:0] : start_hdr_cnt;
  wire [CX_SET_CNT_W-1:0] base_count = base_slice[SL_SET_CNT_LSB+:CX_SET_CNT_W];
  wire [CX_SET_CNT_W-1:0] base_count_limited = (base_count > SET_ENTRIES[CX_SET_CNT_W-1:0]) ?
      SET_ENTRIES[CX_SET_CNT_W-1:0] : base_count;

  // START image
  reg [RUL_SLICE_W-1:0] start_slice;
  always @* begin
    start_slice = base_slice;
    if (start_take_list || !start_slot_valid) begin
      start_slice[SL_GROUP_LSB+:GROUP_W] = start_group;
      start_slice[SL_HDR_CNT_LSB+:ST_HDR_CNT_W] = start_hdr_limited;
      start_slice[SL_HDR_OVF_LSB] = start_hdr_ovf;
      start_slice[SL_HDR_IDS_LSB+:ST_HDR_IDS_W] = start_hdr_ids;
    end
    start_slice[SL_LISTED_LSB] = 1'b1;
    start_slice[SL_WRAPPED_LSB] = start_wrapped;
    start_slice[SL_HIGH_LSB] = start_high;
    if (start_reset_set || !start_slot_valid) begin
      start_slice[SL_SET_CNT_LSB+:CX_SET_CNT_W] = {CX_SET_CNT_W{1'b0}};
    end else begin
      start_slice[SL_SET_CNT_LSB+:CX_SET_CNT_W] = base_count_limited;
    end
  end

  // Masks hold every entry when a count exceeds the limit
  wire [SET_ENTRIES-1:0] start_valid = set_mask(start_slice[SL_SET_CNT_LSB+:CX_SET_CNT_W]);
  wire [HDR_LIST_N-1:0] start_hdr_valid = hdr_mask(start_slice[SL_HDR_CNT_LSB+:ST_HDR_CNT_W]);
  wire [SET_ENTRIES-1:0] load_valid = set_mask(next_slice[SL_SET_CNT_LSB+:CX_SET_CNT_W]);
  wire [HDR_LIST_N-1:0] load_hdr_valid = hdr_mask(next_slice[SL_HDR_CNT_LSB+:ST_HDR_CNT_W]);

  // Image the lane event is inserted into
  wire [RUL_SLICE_W-1:0] pre_slice = op_start ? start_slice : work_slice;
  wire [RUL_SET_W-1:0] pre_set = op_start ? base_set : work_set;
  wire [SET_ENTRIES-1:0] pre_valid = op_start ? start_valid : work_valid;
  wire pre_pkt_ovf = op_start ? 1'b0 : work_pkt_ovf;

  // Entries of the event's content, and its header against the list
  wire [HDR_LIST_N-1:0] pre_hdr_valid = op_start ? start_hdr_valid : work_hdr_valid;
  reg [SET_ENTRIES-1:0] insert_same;
  reg [HDR_LIST_N-1:0] insert_hdr_same;
  always @* begin
    for (i = 0; i < SET_ENTRIES; i = i + 1) begin
      insert_same[i] = pre_valid[i] &&
          (pre_set[i*SET_ENTRY_W+:CONTENT_ID_W] == insert_entry[CONTENT_ID_W-1:0]);
    end
    for (p = 0; p < HDR_LIST_N; p = p + 1) begin
      insert_hdr_same[p] = pre_hdr_valid[p] &&
          (pre_slice[SL_HDR_IDS_LSB+p*HDR_ID_W+:HDR_ID_W] == insert_hdr);
    end
  end

  localparam integer END_W = SET_ENTRY_W - CONTENT_ID_W;
  wire [END_W-1:0] insert_end = insert_entry[SET_ENTRY_W-1:CONTENT_ID_W];

  // Lowest entry of the content, overwritten by keep last. A keep-first entry is overwritten
  // too once the event ends 2^30 or more after it, because serial compares cannot reach an
  // entry 2^31 old.
  reg [SET_ENTRIES-1:0] insert_first;
  reg [SET_ENTRIES-1:0] insert_aged;
  reg [END_W-1:0] insert_age;
  reg insert_seen;
  always @* begin
    insert_seen = 1'b0;
    insert_age  = {END_W{1'b0}};
    for (t = 0; t < SET_ENTRIES; t = t + 1) begin
      insert_first[t] = insert_same[t] && !insert_seen;
      insert_seen = insert_seen || insert_same[t];
      insert_age = insert_end - pre_set[t*SET_ENTRY_W+CONTENT_ID_W+:END_W];
      insert_aged[t] = insert_age[END_W-1] || insert_age[END_W-2];
    end
  end

  wire insert_present = (insert_same != {SET_ENTRIES{1'b0}});
  wire insert_beyond = insert_past ||
      (insert_end > {{(SET_ENTRY_W - CONTENT_ID_W - RC_LIMIT_W) {1'b0}}, insert_limit});
  wire insert_kept = (insert_keep != KEEP_NONE) &&
      (!insert_hdr_valid || (insert_hdr_same != {HDR_LIST_N{1'b0}})) &&
      (!insert_limit_valid || !insert_beyond);
  wire insert_wanted = op_insert && insert_kept && ((insert_keep == KEEP_EVERY) || !insert_present);
  wire insert_stale = ((insert_first & insert_aged) != {SET_ENTRIES{1'b0}});
  wire insert_replace = op_insert && insert_kept && insert_present &&
      ((insert_keep == KEEP_LAST) || ((insert_keep == KEEP_FIRST) && insert_stale));
  wire set_full = pre_valid[SET_ENTRIES-1];
  wire [SET_ENTRIES-1:0] insert_at = {pre_valid[SET_ENTRIES-2:0], 1'b1} & ~pre_valid &
      {SET_ENTRIES{insert_wanted}};
  wire [SET_ENTRIES-1:0] replace_at = insert_first & {SET_ENTRIES{insert_replace}};
  assign insert_ovf = insert_wanted && set_full;

  reg [RUL_SLICE_W-1:0] post_slice;
  reg [  RUL_SET_W-1:0] post_set;
  always @* begin
    post_slice = pre_slice;
    post_set   = pre_set;
    for (k = 0; k < SET_ENTRIES; k = k + 1) begin
      if (insert_at[k]) begin
        post_set[k*SET_ENTRY_W+:SET_ENTRY_W] = insert_entry;
        post_slice[SL_DIRTY_LSB+k/SET_LINE_ENTRIES] = 1'b1;
      end
      if (replace_at[k]) begin
        post_set[k*SET_ENTRY_W+CONTENT_ID_W+:END_W] = insert_end;
        post_slice[SL_DIRTY_LSB+k/SET_LINE_ENTRIES] = 1'b1;
      end
    end
    if (insert_wanted && !set_full) begin
      post_slice[SL_SET_CNT_LSB+:CX_SET_CNT_W] = pre_slice[SL_SET_CNT_LSB+:CX_SET_CNT_W] +
          {{(CX_SET_CNT_W - 1) {1'b0}}, 1'b1};
    end
    if (end_update) begin
      post_slice[SL_WRAPPED_LSB] = pre_slice[SL_WRAPPED_LSB] || end_wrapped;
      post_slice[SL_HIGH_LSB] = end_high;
    end
  end

  wire [SET_ENTRIES-1:0] post_valid = pre_valid | insert_at;
  wire post_pkt_ovf = pre_pkt_ovf || insert_ovf;

  // Next image
  assign next_slice = op_fill ? fill_slice : op_evict ? base_slice : post_slice;
  assign next_set = op_fill ? fill_set : op_evict ? base_set : post_set;
  assign next_pkt_ovf = op_en ? post_pkt_ovf : work_pkt_ovf;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      work_valid <= {SET_ENTRIES{1'b0}};
      work_hdr_valid <= {HDR_LIST_N{1'b0}};
      work_pkt_ovf <= 1'b0;
    end else if (op_en) begin
      if (op_fill || op_evict) begin
        work_valid <= load_valid;
        work_hdr_valid <= load_hdr_valid;
        work_pkt_ovf <= 1'b0;
      end else begin
        work_valid <= post_valid;
        if (op_start) begin
          work_hdr_valid <= start_hdr_valid;
        end
        work_pkt_ovf <= post_pkt_ovf;
      end
    end
  end

  // Wide state qualified by the valid masks
  always @(posedge clk) begin
    if (op_en) begin
      work_slice <= next_slice;
      work_set   <= next_set;
    end
  end

  // Rule check: header ID in the list, every content in the set or the event's own
  reg [HDR_LIST_N-1:0] hdr_same;
  always @* begin
    for (j = 0; j < HDR_LIST_N; j = j + 1) begin
      hdr_same[j] = work_hdr_valid[j] &&
          (work_slice[SL_HDR_IDS_LSB+j*HDR_ID_W+:HDR_ID_W] == chk_hdr);
    end
  end

  assign chk_hdr_hit = (hdr_same != {HDR_LIST_N{1'b0}});

  localparam integer OCC = SET_ENTRIES + 1;

  reg [CONTENT_ID_W-1:0] wanted;
  always @* begin
    for (m = 0; m < RR_CONTENTS_N; m = m + 1) begin
      wanted = chk_contents[m*CONTENT_ID_W+:CONTENT_ID_W];
      for (n = 0; n < SET_ENTRIES; n = n + 1) begin
        chk_hits[m*OCC+n] = work_valid[n] && (work_set[n*SET_ENTRY_W+:CONTENT_ID_W] == wanted);
      end
      chk_hits[m*OCC+SET_ENTRIES] = (wanted == chk_content);
    end
  end

  assign hdr_ids = work_slice[SL_HDR_IDS_LSB+:ST_HDR_IDS_W];

  // First appearance of each listed header ID, registered with the list so the shared walk
  // starts from a flop rather than from 120 compares
  wire [HDR_LIST_N-1:0] hdr_valid_next = (op_fill || op_evict) ? load_hdr_valid :
      op_start ? start_hdr_valid : work_hdr_valid;
  reg [HDR_LIST_N-1:0] first_next;
  always @* begin
    for (h = 0; h < HDR_LIST_N; h = h + 1) begin
      first_next[h] = hdr_valid_next[h];
      for (u = 0; u < h; u = u + 1) begin
        if (hdr_valid_next[u] && (next_slice[SL_HDR_IDS_LSB+u*HDR_ID_W+:HDR_ID_W] ==
                                  next_slice[SL_HDR_IDS_LSB+h*HDR_ID_W+:HDR_ID_W])) begin
          first_next[h] = 1'b0;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_first <= {HDR_LIST_N{1'b0}};
    end else if (op_en) begin
      hdr_first <= first_next;
    end
  end

  // Companions are the rule's other contents, so the set alone decides
  always @* begin
    for (d = 0; d < RG_DICT_N; d = d + 1) begin
      dict_present[d] = 1'b0;
      for (q = 0; q < SET_ENTRIES; q = q + 1) begin
        if (work_valid[q] &&
            (work_set[q*SET_ENTRY_W+:CONTENT_ID_W] == dict[d*CONTENT_ID_W+:CONTENT_ID_W])) begin
          dict_present[d] = 1'b1;
        end
      end
    end
  end

  always @* begin
    for (e = 0; e < SET_ENTRIES; e = e + 1) begin
      chk_ends[e*END_W+:END_W] = work_set[e*SET_ENTRY_W+CONTENT_ID_W+:END_W];
    end
    chk_ends[SET_ENTRIES*END_W+:END_W] = chk_end;
  end

endmodule
