// Directory lines and overflow stash of the miss handlers
//
// We keep the directory lines that each handler has read, build the line of an inserted flow
// and issue its directory write. The stash keeps a valid bit, a fingerprint, the cache set and
// both buckets per entry on chip, so that a FLUSH finds a stash flow by its flow index and an
// aging visit finds a stash flow that can move back into the way it has freed. A stash search
// takes three cycles (fingerprint registered, compare of all entries, then the first match),
// so the wide compare has a cycle of its own.
module mw_flw_dir (
    clk,
    rst_n,
    search_valid,
    search_handler,
    search_fingerprint,
    search_from,
    found_valid,
    found_handler,
    found_hit,
    found_flow,
    found_after,
    stash_free_any,
    stash_free_flow,
    table_size,
    entry_index,
    entry_valid,
    entry_set,
    entry_bucket,
    entry_bucket_b,
    move_search_valid,
    move_search_handler,
    move_search_bucket,
    move_search_from,
    move_found_valid,
    move_found_handler,
    move_found_hit,
    move_found_entry,
    move_found_fingerprint,
    move_found_set,
    stash_free_valid,
    stash_free_entry,
    line_valid,
    line_handler,
    line_second,
    line_data,
    insert_read,
    insert_handler,
    insert_to_stash,
    insert_second,
    insert_bucket_a,
    insert_bucket_b,
    insert_flow,
    insert_fingerprint,
    insert_set,
    insert_loading,
    clear_read,
    clear_ways,
    clear_move,
    clear_move_way,
    clear_move_entry,
    reloc_read,
    reloc_second,
    reloc_way,
    reloc_cand_valid,
    reloc_cand_recorded,
    reloc_cand_other,
    reloc_cand_fp,
    reloc_cand_set,
    reloc_line_valid,
    reloc_write,
    reloc_bucket,
    reloc_from,
    reloc_fp,
    reloc_set,
    reloc_free,
    way_read,
    way_handler,
    way_data,
    dir_write_valid,
    dir_write_addr,
    dir_write_tag,
    dir_write_line,
    dir_write_take,
    dir_base,
    buckets_log2
);
  parameter integer SLOTS = 8192;
  parameter integer HANDLERS = 64;
  parameter integer STASH_ENTRIES = 256;

  `include "mw_stream.vh"
  `include "mw_ctx.vh"
  `include "mw_mem_if.vh"

  localparam integer H_W = (HANDLERS > 1) ? $clog2(HANDLERS) : 1;
  localparam integer SET_W = $clog2(SLOTS / 4);
  localparam integer IX_W = REC_FLOW_W;
  localparam integer BKT_W = IX_W - 2;
  localparam integer BKT_LIMIT = IX_W - 3;
  localparam [4:0] BKT_MAX = BKT_LIMIT[4:0];

  `include "mw_flw_defs.vh"

  localparam integer LINE_W = DIR_LINE_W;
  localparam integer FP_W = 32;
  localparam integer S = STASH_ENTRIES;
  localparam integer S_W = (STASH_ENTRIES > 1) ? $clog2(STASH_ENTRIES) : 1;

  input wire clk;
  input wire rst_n;

  // Stash search
  input wire search_valid;
  input wire [H_W-1:0] search_handler;
  input wire [FP_W-1:0] search_fingerprint;
  input wire [S_W:0] search_from;
  output reg found_valid;
  output reg [H_W-1:0] found_handler;
  output wire found_hit;
  output wire [IX_W-1:0] found_flow;
  output wire [S_W:0] found_after;
  output wire stash_free_any;
  output wire [IX_W-1:0] stash_free_flow;
  output reg [IX_W:0] table_size;

  // Stash entry of a flow index
  input wire [S_W-1:0] entry_index;
  output wire entry_valid;
  output wire [SET_W-1:0] entry_set;
  output wire [BKT_W-1:0] entry_bucket;
  output wire [BKT_W-1:0] entry_bucket_b;

  // Stash flow with a candidate bucket, found like a fingerprint, and a stash entry freed
  input wire move_search_valid;
  input wire [H_W-1:0] move_search_handler;
  input wire [BKT_W-1:0] move_search_bucket;
  input wire [S_W:0] move_search_from;
  output reg move_found_valid;
  output reg [H_W-1:0] move_found_handler;
  output wire move_found_hit;
  output wire [S_W-1:0] move_found_entry;
  output wire [FP_W-1:0] move_found_fingerprint;
  output wire [SET_W-1:0] move_found_set;
  input wire stash_free_valid;
  input wire [S_W-1:0] stash_free_entry;

  // Directory lines read by the handlers
  input wire line_valid;
  input wire [H_W-1:0] line_handler;
  input wire line_second;
  input wire [LINE_W-1:0] line_data;

  // Insert of a new flow
  input wire insert_read;
  input wire [H_W-1:0] insert_handler;
  input wire insert_to_stash;
  input wire insert_second;
  input wire [BKT_W-1:0] insert_bucket_a;
  input wire [BKT_W-1:0] insert_bucket_b;
  input wire [IX_W-1:0] insert_flow;
  input wire [FP_W-1:0] insert_fingerprint;
  input wire [SET_W-1:0] insert_set;
  output reg insert_loading;

  // Ways cleared by an aging visit, and the line read back for the visit's next way
  input wire clear_read;
  input wire [3:0] clear_ways;
  input wire clear_move;
  input wire [1:0] clear_move_way;
  input wire [S_W-1:0] clear_move_entry;
  input wire way_read;
  input wire [H_W-1:0] way_handler;
  output wire [LINE_W-1:0] way_data;

  // Relocation: a way of line A or B as candidate, line O, and line O written with the resident
  input wire reloc_read;
  input wire reloc_second;
  input wire [1:0] reloc_way;
  output reg reloc_cand_valid;
  output wire reloc_cand_recorded;
  output wire [BKT_W-1:0] reloc_cand_other;
  output wire [FP_W-1:0] reloc_cand_fp;
  output wire [SET_W-1:0] reloc_cand_set;
  input wire reloc_line_valid;
  input wire reloc_write;
  input wire [BKT_W-1:0] reloc_bucket;
  input wire [BKT_W-1:0] reloc_from;
  input wire [FP_W-1:0] reloc_fp;
  input wire [SET_W-1:0] reloc_set;
  input wire [1:0] reloc_free;

  // Directory write request
  output reg dir_write_valid;
  output reg [DRAM_ADDR_W-1:0] dir_write_addr;
  output reg [MEM_TAG_W-1:0] dir_write_tag;
  output reg [LINE_W-1:0] dir_write_line;
  input wire dir_write_take;

  input wire [DRAM_ADDR_W-1:0] dir_base;
  input wire [4:0] buckets_log2;

  // Stash flows take the flow indices just above the table, and buckets_log2 is limited so
  // that these fit
  // Every entry is compared each cycle, so the entries are flops, not a memory
  reg [S-1:0] stash_valid;
  reg [S*FP_W-1:0] stash_fp;
  reg [S*SET_W-1:0] stash_set;
  reg [S*BKT_W-1:0] stash_bucket;
  reg [S*BKT_W-1:0] stash_bucket_b;
  wire [4:0] bucket_bits = (buckets_log2 > BKT_MAX) ? BKT_MAX : buckets_log2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_size <= {(IX_W + 1) {1'b0}};
    end else begin
      table_size <= {{IX_W{1'b0}}, 1'b1} << (bucket_bits + 5'd2);
    end
  end

  // ---------------------------------------------------------------------------
  // Stash search
  reg compare_valid;
  reg [H_W-1:0] compare_handler;
  reg [FP_W-1:0] compare_fingerprint;
  reg [S_W:0] compare_from;
  reg [S-1:0] stash_match;
  reg [S-1:0] match;

  always @* begin : stash_compare
    integer e;
    for (e = 0; e < S; e = e + 1) begin
      stash_match[e] = stash_valid[e] && (stash_fp[e*FP_W+:FP_W] == compare_fingerprint) &&
          (e >= compare_from);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compare_valid <= 1'b0;
      compare_handler <= {H_W{1'b0}};
      found_valid <= 1'b0;
      found_handler <= {H_W{1'b0}};
      match <= {S{1'b0}};
    end else begin
      compare_valid <= search_valid;
      compare_handler <= search_handler;
      found_valid <= compare_valid;
      found_handler <= compare_handler;
      match <= stash_match;
    end
  end

  always @(posedge clk) begin
    if (search_valid) begin
      compare_fingerprint <= search_fingerprint;
      compare_from <= search_from;
    end
  end

  wire [S_W-1:0] found_entry;
  wire [S_W-1:0] free_entry;

  mw_ffs #(
      .N    (S),
      .IDX_W(S_W)
  ) u_found_ffs (
      .vec  (match),
      .found(found_hit),
      .index(found_entry)
  );

  mw_ffs #(
      .N    (S),
      .IDX_W(S_W)
  ) u_free_ffs (
      .vec  (~stash_valid),
      .found(stash_free_any),
      .index(free_entry)
  );

  // Stash indices fit in a flow index, so the top bits of these sums are zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire [IX_W:0] found_flow_wide = table_size + {{(IX_W + 1 - S_W) {1'b0}}, found_entry};
  wire [IX_W:0] free_flow_wide = table_size + {{(IX_W + 1 - S_W) {1'b0}}, free_entry};
  /* verilator lint_on UNUSEDSIGNAL */
  assign found_flow = found_flow_wide[IX_W-1:0];
  assign stash_free_flow = free_flow_wide[IX_W-1:0];
  assign found_after = {1'b0, found_entry} + {{S_W{1'b0}}, 1'b1};

  // Stash entries are taken by the handler's insert turn
  wire stash_take = insert_read && insert_to_stash;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stash_valid <= {S{1'b0}};
    end else begin
      if (stash_take) begin
        stash_valid[free_entry] <= 1'b1;
      end
      if (stash_free_valid) begin
        stash_valid[stash_free_entry] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (stash_take) begin
      stash_fp[free_entry*FP_W+:FP_W] <= insert_fingerprint;
      stash_set[free_entry*SET_W+:SET_W] <= insert_set;
      stash_bucket[free_entry*BKT_W+:BKT_W] <= insert_bucket_a;
      stash_bucket_b[free_entry*BKT_W+:BKT_W] <= insert_bucket_b;
    end
  end

  assign entry_bucket_b = stash_bucket_b[entry_index*BKT_W+:BKT_W];

  // Bucket search, in the same three steps as the fingerprint search
  reg move_compare_valid;
  reg [H_W-1:0] move_compare_handler;
  reg [BKT_W-1:0] move_compare_bucket;
  reg [S_W:0] move_compare_from;
  reg [S-1:0] move_match;
  reg [S-1:0] move_match_q;

  always @* begin : move_compare
    integer e;
    for (e = 0; e < S; e = e + 1) begin
      move_match[e] = stash_valid[e] && ((stash_bucket[e*BKT_W+:BKT_W] == move_compare_bucket) ||
                                         (stash_bucket_b[e*BKT_W+:BKT_W] == move_compare_bucket)) &&
          (e >= move_compare_from);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      move_compare_valid <= 1'b0;
      move_compare_handler <= {H_W{1'b0}};
      move_found_valid <= 1'b0;
      move_found_handler <= {H_W{1'b0}};
      move_match_q <= {S{1'b0}};
    end else begin
      move_compare_valid <= move_search_valid;
      move_compare_handler <= move_search_handler;
      move_found_valid <= move_compare_valid;
      move_found_handler <= move_compare_handler;
      move_match_q <= move_match;
    end
  end

  always @(posedge clk) begin
    if (move_search_valid) begin
      move_compare_bucket <= move_search_bucket;
      move_compare_from   <= move_search_from;
    end
  end

  mw_ffs #(
      .N    (S),
      .IDX_W(S_W)
  ) u_move_ffs (
      .vec  (move_match_q),
      .found(move_found_hit),
      .index(move_found_entry)
  );

  assign move_found_fingerprint = stash_fp[move_found_entry*FP_W+:FP_W];
  assign move_found_set = stash_set[move_found_entry*SET_W+:SET_W];

  assign entry_valid  = stash_valid[entry_index];
  assign entry_set    = stash_set[entry_index*SET_W+:SET_W];
  assign entry_bucket = stash_bucket[entry_index*BKT_W+:BKT_W];

  // ---------------------------------------------------------------------------
  // Directory lines, two per handler
  wire [LINE_W-1:0] dir_line_data;

  mw_ram_1r1w #(
      .WIDTH (LINE_W),
      .DEPTH (2 * HANDLERS),
      .ADDR_W(H_W + 1)
  ) u_dir_line_ram (
      .clk(clk),
      .rd_en(insert_read || clear_read || way_read || reloc_read),
      .rd_addr(way_read ? {way_handler, 1'b0} : reloc_read ? {insert_handler, reloc_second} :
               {insert_handler, insert_read && insert_second && !insert_to_stash}),
      .rd_data(dir_line_data),
      .wr_en(line_valid),
      .wr_addr({line_handler, line_second}),
      .wr_data(line_data)
  );

  assign way_data = dir_line_data;

  // Way of a relocation candidate, one cycle after its read
  reg [1:0] reloc_cand_way;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reloc_cand_valid <= 1'b0;
      reloc_cand_way   <= 2'd0;
    end else begin
      reloc_cand_valid <= reloc_read;
      reloc_cand_way   <= reloc_way;
    end
  end

  wire [3:0] cand_recorded_bits = dir_line_data[DIR_RECORDED_LSB+:4];
  assign reloc_cand_recorded = cand_recorded_bits[reloc_cand_way] &&
      dir_line_data[reloc_cand_way*DIR_WAY_W+DIR_WAY_VALID_LSB];
  assign reloc_cand_other = dir_line_data[DIR_OTHER_LSB+reloc_cand_way*DIR_OTHER_W+:BKT_W];
  assign reloc_cand_fp = dir_line_data[reloc_cand_way*DIR_WAY_W+DIR_WAY_FP_LSB+:FP_W];
  assign reloc_cand_set = dir_line_data[reloc_cand_way*DIR_WAY_W+DIR_WAY_SET_LSB+:SET_W];

  // Line O of the relocation in progress
  reg [LINE_W-1:0] line_o;

  always @(posedge clk) begin
    if (reloc_line_valid) begin
      line_o <= line_data;
    end
  end

  // Other bucket of a stash flow that moves back into the visited bucket
  wire [BKT_W-1:0] move_other = (stash_bucket[clear_move_entry*BKT_W+:BKT_W] == insert_bucket_a) ?
      stash_bucket_b[clear_move_entry*BKT_W+:BKT_W] : stash_bucket[clear_move_entry*BKT_W+:BKT_W];

  // ---------------------------------------------------------------------------
  // Line of the inserted flow or of the aging visit, one cycle after the handler's turn
  reg [H_W-1:0] loaded_handler;
  reg [BKT_W-1:0] loaded_bucket;
  reg loaded_stash;
  reg [1:0] loaded_way;
  reg [FP_W-1:0] loaded_fingerprint;
  reg [SET_W-1:0] loaded_set;
  reg [3:0] loaded_clear;
  reg loaded_move;
  reg loaded_reloc;
  reg [BKT_W-1:0] loaded_other;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      insert_loading <= 1'b0;
      loaded_handler <= {H_W{1'b0}};
      loaded_bucket  <= {BKT_W{1'b0}};
      loaded_stash   <= 1'b0;
    end else begin
      insert_loading <= insert_read || clear_read || reloc_write;
      loaded_handler <= insert_handler;
      loaded_bucket  <= reloc_write ? reloc_bucket :
          (insert_to_stash || clear_read) ? insert_bucket_a : insert_flow[IX_W-1:2];
      loaded_stash <= insert_to_stash && !clear_read && !reloc_write;
    end
  end

  always @(posedge clk) begin
    if (insert_read || clear_read || reloc_write) begin
      loaded_clear <= clear_read ? clear_ways : 4'd0;
      loaded_move  <= clear_read && clear_move;
      loaded_reloc <= reloc_write;
      loaded_way   <= reloc_write ? reloc_free : clear_read ? clear_move_way : insert_flow[1:0];
    end
    if (insert_read || clear_read || reloc_write) begin
      loaded_fingerprint <= reloc_write ? reloc_fp : insert_fingerprint;
      loaded_set <= reloc_write ? reloc_set : insert_set;
      loaded_other <= reloc_write ? reloc_from : clear_read ? move_other :
          insert_second ? insert_bucket_a : insert_bucket_b;
    end
  end

  // Zero extension of the handler number to a tag, upper bits unused
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MEM_TAG_W+H_W-1:0] loaded_tag_wide = {{MEM_TAG_W{1'b0}}, loaded_handler};
  /* verilator lint_on UNUSEDSIGNAL */
  reg [LINE_W-1:0] insert_line;
  reg [DIR_WAY_W-1:0] insert_way;

  reg [LINE_W-1:0] cleared_line;
  wire [3:0] loaded_way_bit = 4'b0001 << loaded_way;
  integer w;

  always @* begin
    insert_way = {DIR_WAY_W{1'b0}};
    insert_way[DIR_WAY_VALID_LSB] = 1'b1;
    insert_way[DIR_WAY_FP_LSB+:FP_W] = loaded_fingerprint;
    insert_way[DIR_WAY_SET_LSB+:SET_W] = loaded_set;
    cleared_line = dir_line_data;
    for (w = 0; w < 4; w = w + 1) begin
      if (loaded_clear[w]) begin
        cleared_line[w*DIR_WAY_W+:DIR_WAY_W] = {DIR_WAY_W{1'b0}};
        cleared_line[DIR_RECORDED_LSB+w] = 1'b0;
      end
    end
    insert_line = loaded_reloc ? line_o : dir_line_data;
    if (loaded_clear != 4'd0) begin
      insert_line = cleared_line;
      if (loaded_move) begin
        insert_line[loaded_way*DIR_WAY_W+:DIR_WAY_W] = insert_way;
        insert_line[DIR_OTHER_LSB+loaded_way*DIR_OTHER_W+:DIR_OTHER_W] = loaded_other;
        insert_line[DIR_RECORDED_LSB+:4] = insert_line[DIR_RECORDED_LSB+:4] | loaded_way_bit;
      end
    end else if (loaded_stash) begin
      insert_line[DIR_OVERFLOW_LSB] = 1'b1;
    end else begin
      insert_line[loaded_way*DIR_WAY_W+:DIR_WAY_W] = insert_way;
      insert_line[DIR_OTHER_LSB+loaded_way*DIR_OTHER_W+:DIR_OTHER_W] = loaded_other;
      insert_line[DIR_RECORDED_LSB+:4] = insert_line[DIR_RECORDED_LSB+:4] | loaded_way_bit;
    end
  end

  // Directory write request
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dir_write_valid <= 1'b0;
      dir_write_addr  <= {DRAM_ADDR_W{1'b0}};
      dir_write_tag   <= {MEM_TAG_W{1'b0}};
    end else begin
      if (dir_write_take) begin
        dir_write_valid <= 1'b0;
      end
      if (insert_loading) begin
        dir_write_valid <= 1'b1;
        dir_write_addr  <= dir_base + {{(DRAM_ADDR_W - BKT_W - 6) {1'b0}}, loaded_bucket, 6'd0};
        dir_write_tag   <= loaded_tag_wide[MEM_TAG_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (insert_loading) begin
      dir_write_line <= insert_line;
    end
  end

endmodule
