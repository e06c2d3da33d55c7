// Write engine of the flow table: directory sweep, directory writes, write-backs
//
// Writes go out one at a time with their data beats. Each write-back holds a pending-eviction
// entry from its EVICT until its B response, and the miss handlers look their context reads
// up in these entries. An entry of an EVICT sent by aging is dropped when its context comes
// back, with no write, unless the context shows held segments: then it is written back as
// usual and the visit keeps the flow's way. The context of a stash flow that moves back is copied to its new flow
// index with the handler's tag, like a directory write. After reset the whole configured
// directory is written with zero lines once flow_start is pulsed.
module mw_flw_write (
    clk,
    rst_n,
    dir_write_valid,
    dir_write_addr,
    dir_write_tag,
    dir_write_line,
    dir_write_take,
    dir_done_valid,
    dir_done_handler,
    copy_load,
    copy_addr,
    copy_tag,
    copy_data,
    copy_busy,
    lookup_flow,
    lookup_hit,
    pev_alloc_valid,
    pev_alloc_flow,
    pev_alloc_static,
    pev_alloc_discard,
    pev_alloc_handler,
    pev_alloc_way,
    pev_room,
    pev_discard_any,
    keep_valid,
    keep_handler,
    keep_way,
    ev_valid,
    ev_ready,
    ev_flow,
    ev_ctx,
    ev_static_dirty,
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
    dir_base,
    ctx_base,
    stash_base,
    buckets_log2,
    flow_start,
    sweep_done,
    write_error
);
  parameter integer HANDLERS = 64;
  parameter integer PENDING_EVICTS = 64;
  parameter integer STASH_ENTRIES = 256;

  `include "mw_stream.vh"
  `include "mw_ctx.vh"
  `include "mw_mem_if.vh"

  localparam integer H_W = (HANDLERS > 1) ? $clog2(HANDLERS) : 1;
  localparam integer E = PENDING_EVICTS;
  localparam integer E_W = (PENDING_EVICTS > 1) ? $clog2(PENDING_EVICTS) : 1;
  localparam integer S_W = (STASH_ENTRIES > 1) ? $clog2(STASH_ENTRIES) : 1;
  localparam integer IX_W = REC_FLOW_W;
  localparam integer BKT_W = IX_W - 2;
  localparam integer BKT_LIMIT = IX_W - 3;
  localparam [4:0] BKT_MAX = BKT_LIMIT[4:0];

  `include "mw_flw_defs.vh"

  localparam integer LINE_W = DIR_LINE_W;

  localparam [1:0] SW_IDLE = 2'd0;
  localparam [1:0] SW_RUN = 2'd1;
  localparam [1:0] SW_DONE = 2'd3;

  localparam [MEM_LEN_W-1:0] LEN_ONE_BEAT = 8'd0;
  localparam [MEM_LEN_W-1:0] LEN_TWO_BEATS = 8'd1;
  localparam [DRAM_ADDR_W-1:0] VOLATILE_OFFSET = 40'd64;
  localparam [E_W:0] E_ROOM_LIMIT = E[E_W:0] - 2;

  input wire clk;
  input wire rst_n;

  // Directory write of an inserted flow
  input wire dir_write_valid;
  input wire [DRAM_ADDR_W-1:0] dir_write_addr;
  input wire [MEM_TAG_W-1:0] dir_write_tag;
  input wire [LINE_W-1:0] dir_write_line;
  output wire dir_write_take;
  output wire dir_done_valid;
  output wire [H_W-1:0] dir_done_handler;

  // Context copy of a stash flow that moves back
  input wire copy_load;
  input wire [DRAM_ADDR_W-1:0] copy_addr;
  input wire [MEM_TAG_W-1:0] copy_tag;
  input wire [CTX_W-1:0] copy_data;
  output reg copy_busy;

  // Pending evictions
  input wire [IX_W-1:0] lookup_flow;
  output wire lookup_hit;
  input wire pev_alloc_valid;
  input wire [IX_W-1:0] pev_alloc_flow;
  input wire pev_alloc_static;
  input wire pev_alloc_discard;
  input wire [H_W-1:0] pev_alloc_handler;
  input wire [1:0] pev_alloc_way;
  output wire pev_room;
  output wire pev_discard_any;
  output wire keep_valid;
  output wire [H_W-1:0] keep_handler;
  output wire [1:0] keep_way;

  // Evicted contexts
  input wire ev_valid;
  output wire ev_ready;
  input wire [IX_W-1:0] ev_flow;
  input wire [CTX_W-1:0] ev_ctx;
  input wire ev_static_dirty;

  // DRAM client, write side
  output reg mem_wr_valid;
  input wire mem_wr_ready;
  output reg [DRAM_ADDR_W-1:0] mem_wr_addr;
  output reg [MEM_LEN_W-1:0] mem_wr_len;
  output reg [MEM_TAG_W-1:0] mem_wr_tag;
  output wire mem_wdat_valid;
  input wire mem_wdat_ready;
  output wire [DRAM_DATA_W-1:0] mem_wdat_data;
  output wire mem_wdat_last;
  input wire mem_b_valid;
  input wire [MEM_TAG_W-1:0] mem_b_tag;
  input wire mem_b_err;

  // Configuration
  input wire [DRAM_ADDR_W-1:0] dir_base;
  input wire [DRAM_ADDR_W-1:0] ctx_base;
  input wire [DRAM_ADDR_W-1:0] stash_base;
  input wire [4:0] buckets_log2;
  input wire flow_start;
  output wire sweep_done;
  output reg write_error;

  reg mem_wr_is_dir;

  // Zero extension of the entry number to a tag, upper bits unused
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MEM_TAG_W+E_W-1:0] ev_tag_wide;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [4:0] bucket_bits = (buckets_log2 > BKT_MAX) ? BKT_MAX : buckets_log2;
  wire [IX_W:0] table_size = {{IX_W{1'b0}}, 1'b1} << (bucket_bits + 5'd2);

  // Context address of a table flow or of a stash flow; an offset into the stash is below
  // the stash size
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [DRAM_ADDR_W-1:0] context_address;
    input [IX_W-1:0] flow;
    input [IX_W:0] size;
    input [DRAM_ADDR_W-1:0] table_base;
    input [DRAM_ADDR_W-1:0] stash_region;
    reg [IX_W:0] offset;
    begin
      offset = {1'b0, flow} - size;
      if ({1'b0, flow} >= size) begin
        context_address = stash_region + {{(DRAM_ADDR_W - S_W - 7) {1'b0}}, offset[S_W-1:0], 7'd0};
      end else begin
        context_address = table_base + {{(DRAM_ADDR_W - IX_W - 7) {1'b0}}, flow, 7'd0};
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Pending evictions, looked up by the flow of a context read and by returned contexts
  reg [E-1:0] pev_valid;
  reg [IX_W-1:0] pev_flow[0:E-1];
  reg [E-1:0] pev_static;
  reg [E-1:0] pev_discard;
  reg [H_W-1:0] pev_owner[0:E-1];
  reg [1:0] pev_way[0:E-1];
  reg [E_W:0] pev_used;
  reg [E-1:0] pev_hit_vec;
  reg [E-1:0] pev_ev_vec;

  integer i2;
  always @* begin
    for (i2 = 0; i2 < E; i2 = i2 + 1) begin
      pev_hit_vec[i2] = pev_valid[i2] && (pev_flow[i2] == lookup_flow);
      pev_ev_vec[i2]  = pev_valid[i2] && (pev_flow[i2] == ev_flow);
    end
  end

  assign lookup_hit = (pev_hit_vec != {E{1'b0}});
  assign pev_room = (pev_used <= E_ROOM_LIMIT);
  assign pev_discard_any = ((pev_valid & pev_discard) != {E{1'b0}});


  // ---------------------------------------------------------------------------
  // Write engine: directory sweep, directory inserts and write-backs
  reg [1:0] sweep_state;
  reg [BKT_W:0] sweep_index;
  reg [BKT_W:0] sweep_total;
  reg [BKT_W:0] sweep_b_left;
  reg [1:0] wdat_left;
  reg wdat_pair;
  reg [DRAM_DATA_W-1:0] wdat_first;
  reg [DRAM_DATA_W-1:0] wdat_second;

  wire engine_idle = !mem_wr_valid && (wdat_left == 2'd0);
  wire sweep_write = engine_idle && (sweep_state == SW_RUN) && (sweep_index != sweep_total);
  assign dir_write_take = engine_idle && (sweep_state == SW_DONE) && dir_write_valid;
  wire copy_take = engine_idle && (sweep_state == SW_DONE) && !dir_write_valid && copy_busy;
  assign ev_ready = engine_idle && (sweep_state == SW_DONE) && !dir_write_valid && !copy_busy;
  reg [DRAM_ADDR_W-1:0] copy_addr_q;
  reg [MEM_TAG_W-1:0] copy_tag_q;
  reg [CTX_W-1:0] copy_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_busy <= 1'b0;
    end else if (copy_load) begin
      copy_busy <= 1'b1;
    end else if (copy_take) begin
      copy_busy <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (copy_load) begin
      copy_addr_q <= copy_addr;
      copy_tag_q  <= copy_tag;
      copy_data_q <= copy_data;
    end
  end
  wire ev_take = ev_valid && ev_ready;
  wire ev_known;
  wire [E_W-1:0] ev_entry;
  wire ev_full = ev_static_dirty || pev_static[ev_entry];
  wire ev_held = ev_ctx[CX_HELD_VALID_LSB];
  wire ev_drop = ev_take && ev_known && pev_discard[ev_entry] && !ev_held;
  assign keep_valid = ev_take && ev_known && pev_discard[ev_entry] && ev_held;
  assign keep_handler = pev_owner[ev_entry];
  assign keep_way = pev_way[ev_entry];
  assign ev_tag_wide = {{MEM_TAG_W{1'b0}}, ev_entry};
  wire [DRAM_ADDR_W-1:0] ev_addr = context_address(
      ev_flow, table_size, ctx_base, stash_base
  ) + (ev_full ? {DRAM_ADDR_W{1'b0}} : VOLATILE_OFFSET);

  mw_ffs #(
      .N    (E),
      .IDX_W(E_W)
  ) u_ev_ffs (
      .vec  (pev_ev_vec),
      .found(ev_known),
      .index(ev_entry)
  );


  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_wr_valid <= 1'b0;
      mem_wr_addr <= {DRAM_ADDR_W{1'b0}};
      mem_wr_len <= LEN_ONE_BEAT;
      mem_wr_tag <= {MEM_TAG_W{1'b0}};
      wdat_left <= 2'd0;
      wdat_pair <= 1'b0;
    end else begin
      if (mem_wr_valid && mem_wr_ready) begin
        mem_wr_valid <= 1'b0;
      end
      if (mem_wdat_valid && mem_wdat_ready) begin
        wdat_left <= wdat_left - 2'd1;
      end
      if (sweep_write) begin
        mem_wr_valid <= 1'b1;
        mem_wr_addr <= dir_base + {{(DRAM_ADDR_W - BKT_W - 7) {1'b0}}, sweep_index, 6'd0};
        mem_wr_len <= LEN_ONE_BEAT;
        mem_wr_tag <= {MEM_TAG_W{1'b0}};
        wdat_left <= 2'd1;
        wdat_pair <= 1'b0;
      end else if (dir_write_take) begin
        mem_wr_valid <= 1'b1;
        mem_wr_addr <= dir_write_addr;
        mem_wr_len <= LEN_ONE_BEAT;
        mem_wr_tag <= dir_write_tag;
        wdat_left <= 2'd1;
        wdat_pair <= 1'b0;
      end else if (copy_take) begin
        mem_wr_valid <= 1'b1;
        mem_wr_addr <= copy_addr_q;
        mem_wr_len <= LEN_TWO_BEATS;
        mem_wr_tag <= copy_tag_q;
        wdat_left <= 2'd2;
        wdat_pair <= 1'b1;
      end else if (ev_take && ev_known && !ev_drop) begin
        mem_wr_valid <= 1'b1;
        mem_wr_addr <= ev_addr;
        mem_wr_len <= ev_full ? LEN_TWO_BEATS : LEN_ONE_BEAT;
        mem_wr_tag <= ev_tag_wide[MEM_TAG_W-1:0];
        wdat_left <= ev_full ? 2'd2 : 2'd1;
        wdat_pair <= ev_full;
      end
    end
  end

  always @(posedge clk) begin
    if (sweep_write) begin
      wdat_first <= {DRAM_DATA_W{1'b0}};
    end else if (dir_write_take) begin
      wdat_first <= {{(DRAM_DATA_W - LINE_W) {1'b0}}, dir_write_line};
    end else if (copy_take) begin
      wdat_first  <= copy_data_q[CTX_BEAT_W-1:0];
      wdat_second <= copy_data_q[CTX_W-1:CTX_BEAT_W];
    end else if (ev_take) begin
      wdat_first  <= ev_full ? ev_ctx[CTX_BEAT_W-1:0] : ev_ctx[CTX_W-1:CTX_BEAT_W];
      wdat_second <= ev_ctx[CTX_W-1:CTX_BEAT_W];
    end
  end

  assign mem_wdat_valid = (wdat_left != 2'd0);
  assign mem_wdat_last  = (wdat_left == 2'd1);
  assign mem_wdat_data  = (wdat_pair && (wdat_left == 2'd1)) ? wdat_second : wdat_first;

  // Outstanding writes per tag. A tag carries at most one directory write (its handler) and
  // one write-back (its pending-eviction entry); B responses of one tag return in issue order.
  reg [63:0] out_dir;
  reg [63:0] out_wb;
  reg [63:0] dir_first;
  wire wr_issue = mem_wr_valid && mem_wr_ready && (sweep_state == SW_DONE);
  wire wr_issue_dir = wr_issue && mem_wr_is_dir;
  wire [5:0] wr_issue_tag = mem_wr_tag;
  wire [5:0] b_tag = mem_b_tag;
  wire b_live = mem_b_valid && (sweep_state == SW_DONE);
  wire b_is_dir = out_dir[b_tag] && (!out_wb[b_tag] || dir_first[b_tag]);
  assign dir_done_valid   = b_live && b_is_dir;
  assign dir_done_handler = b_tag[H_W-1:0];
  wire b_wb_valid = b_live && !b_is_dir && out_wb[b_tag];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_wr_is_dir <= 1'b0;
    end else if (dir_write_take || copy_take) begin
      mem_wr_is_dir <= 1'b1;
    end else if (ev_take) begin
      mem_wr_is_dir <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_dir   <= 64'd0;
      out_wb    <= 64'd0;
      dir_first <= 64'd0;
    end else begin
      if (dir_done_valid) begin
        out_dir[b_tag] <= 1'b0;
      end
      if (b_wb_valid) begin
        out_wb[b_tag] <= 1'b0;
      end
      if (wr_issue_dir) begin
        out_dir[wr_issue_tag] <= 1'b1;
        dir_first[wr_issue_tag] <= !(out_wb[wr_issue_tag] && !(b_wb_valid && b_tag == wr_issue_tag));
      end else if (wr_issue) begin
        out_wb[wr_issue_tag] <= 1'b1;
        dir_first[wr_issue_tag] <= out_dir[wr_issue_tag] && !(dir_done_valid && b_tag == wr_issue_tag);
      end
    end
  end

  // Pending-eviction entries
  wire pev_free_found;
  wire [E_W-1:0] pev_free_entry;
  wire [E_W:0] pev_alloc_one = {{E_W{1'b0}}, pev_alloc_valid};
  wire [E_W:0] pev_done_one = {{E_W{1'b0}}, b_wb_valid};
  wire [E_W:0] pev_drop_one = {{E_W{1'b0}}, ev_drop};

  mw_ffs #(
      .N    (E),
      .IDX_W(E_W)
  ) u_pev_free_ffs (
      .vec  (~pev_valid),
      .found(pev_free_found),
      .index(pev_free_entry)
  );

  integer j7;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pev_valid <= {E{1'b0}};
      pev_static <= {E{1'b0}};
      pev_discard <= {E{1'b0}};
      pev_used <= {(E_W + 1) {1'b0}};
      for (j7 = 0; j7 < E; j7 = j7 + 1) begin
        pev_flow[j7] <= {IX_W{1'b0}};
      end
    end else begin
      pev_used <= pev_used + pev_alloc_one - pev_done_one - pev_drop_one;
      if (b_wb_valid) begin
        pev_valid[b_tag[E_W-1:0]] <= 1'b0;
      end
      if (ev_drop) begin
        pev_valid[ev_entry] <= 1'b0;
      end
      if (keep_valid) begin
        pev_discard[ev_entry] <= 1'b0;
      end
      if (pev_alloc_valid && pev_free_found) begin
        pev_valid[pev_free_entry] <= 1'b1;
        pev_flow[pev_free_entry] <= pev_alloc_flow;
        pev_static[pev_free_entry] <= pev_alloc_static;
        pev_discard[pev_free_entry] <= pev_alloc_discard;
      end
    end
  end

  always @(posedge clk) begin
    if (pev_alloc_valid && pev_free_found) begin
      pev_owner[pev_free_entry] <= pev_alloc_handler;
      pev_way[pev_free_entry]   <= pev_alloc_way;
    end
  end

  // Sweep of the bucket directory after reset, started by flow_start
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_state  <= SW_IDLE;
      sweep_index  <= {(BKT_W + 1) {1'b0}};
      sweep_total  <= {(BKT_W + 1) {1'b0}};
      sweep_b_left <= {(BKT_W + 1) {1'b0}};
    end else begin
      case (sweep_state)
        SW_IDLE: begin
          if (flow_start) begin
            sweep_state <= SW_RUN;
            sweep_index <= {(BKT_W + 1) {1'b0}};
            sweep_total <= {{BKT_W{1'b0}}, 1'b1} << ((buckets_log2 > BKT_MAX) ? BKT_MAX : buckets_log2);
            sweep_b_left <= {{BKT_W{1'b0}}, 1'b1} <<
                ((buckets_log2 > BKT_MAX) ? BKT_MAX : buckets_log2);
          end
        end
        SW_RUN: begin
          if (sweep_write) begin
            sweep_index <= sweep_index + {{BKT_W{1'b0}}, 1'b1};
          end
          if (mem_b_valid) begin
            sweep_b_left <= sweep_b_left - {{BKT_W{1'b0}}, 1'b1};
            if (sweep_b_left == {{BKT_W{1'b0}}, 1'b1}) begin
              sweep_state <= SW_DONE;
            end
          end
        end
        default: sweep_state <= sweep_state;
      endcase
    end
  end

  assign sweep_done = (sweep_state == SW_DONE);


  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_error <= 1'b0;
    end else begin
      write_error <= mem_b_valid && mem_b_err;
    end
  end

endmodule
