// Anchor scanner hash and Bloom lookup. Each payload beat with the 15 bytes
// before it is folded to lower case, and the 4-, 8- and 16-byte windows ending
// at each of the 32 positions are hashed with three H3 hashes per class. Each
// class and hash has its own 64-Kbit partition, stored REPLICAS times so that
// REPLICAS positions are looked up a cycle. With fewer than 32 replicas a beat
// takes 32 / REPLICAS cycles. Results queue in the output FIFO, and new items
// are taken only while the FIFO has room for every item in flight.
module mw_anc_bloom (
    clk,
    rst_n,
    item_valid,
    item_data,
    item_credit,
    out_valid,
    out_ready,
    out_data,
    tbl_valid,
    tbl_id,
    tbl_addr,
    tbl_data
);
  parameter integer REPLICAS = 32;
  parameter integer OUT_DEPTH = 4;

  `include "mw_stream.vh"
  `include "mw_tbl.vh"
  `include "mw_anc_defs.vh"

  input wire clk;
  input wire rst_n;

  // Items from the sequencer
  input wire item_valid;
  input wire [ANC_ITEM_W-1:0] item_data;
  output wire item_credit;

  // Output queue head
  output wire out_valid;
  input wire out_ready;
  output wire [ANC_OUT_W-1:0] out_data;

  // Table writes
  input wire tbl_valid;
  input wire [TBL_ID_W-1:0] tbl_id;
  input wire [TBL_ADDR_W-1:0] tbl_addr;
  input wire [TBL_DATA_W-1:0] tbl_data;

  localparam integer PHASES = ANC_BEAT_BYTES / REPLICAS;
  localparam integer PHASE_W = (PHASES > 1) ? $clog2(PHASES) : 1;
  localparam integer PARTS = ANC_CLASSES * ANC_HASHES;
  localparam integer INDEX_W = 16;
  localparam integer WORD_W = 7;
  localparam integer COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam [COUNT_W+1:0] FLIGHT_LIMIT = OUT_DEPTH[COUNT_W+1:0];
  localparam integer PHASE_LAST_N = PHASES - 1;
  localparam [PHASE_W-1:0] PHASE_LAST = PHASE_LAST_N[PHASE_W-1:0];
  localparam [PHASE_W-1:0] PHASE_ONE = 1;
  localparam integer HITS_LSB = ANC_ITEM_LANE_LSB + PL_HITS_LSB;
  localparam integer HIST_W = 8 * ANC_TAIL_BYTES;

  reg h_valid;
  reg [PHASE_W-1:0] h_phase;
  reg [ANC_ITEM_W-1:0] h_item;
  reg b_valid;
  reg b_last;
  // Read only when a beat takes more than one phase
  /* verilator lint_off UNUSEDSIGNAL */
  reg [PHASE_W-1:0] b_phase;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [ANC_OUT_W-1:0] b_item;
  reg [ANC_CLASSES*32-1:0] b_mask;
  reg [ANC_CLASSES*32-1:0] b_acc;
  reg [ANC_CLASSES*32-1:0] b_hits;

  wire [COUNT_W-1:0] out_count;
  wire out_wr_ready_unused;

  // Items in flight never overrun the output FIFO
  wire h_leave = h_valid && (h_phase == PHASE_LAST);
  wire h_open = !h_valid || h_leave;
  wire [COUNT_W+1:0] in_flight = {2'b00, out_count} + {{(COUNT_W + 1) {1'b0}}, h_valid} +
      {{(COUNT_W + 1) {1'b0}}, b_valid};
  assign item_credit = h_open && (in_flight < FLIGHT_LIMIT);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h_valid <= 1'b0;
      h_phase <= {PHASE_W{1'b0}};
    end else if (h_open) begin
      h_valid <= item_valid;
      h_phase <= {PHASE_W{1'b0}};
    end else begin
      h_phase <= h_phase + PHASE_ONE;
    end
  end

  always @(posedge clk) begin
    if (h_open && item_valid) begin
      h_item <= item_data;
    end
  end

  // Folded bytes: history then beat
  wire [HIST_W-1:0] h_hist = h_item[ANC_ITEM_HIST_LSB+:HIST_W];
  wire [255:0] h_beat = h_item[ANC_ITEM_LANE_LSB+PL_BYTES_LSB+:256];
  wire [375:0] h_raw = {h_beat, h_hist};
  reg [375:0] h_fold;
  integer n;
  always @(*) begin
    for (n = 0; n < 47; n = n + 1) begin
      h_fold[8*n+:8] = ((h_raw[8*n+:8] >= 8'h41) && (h_raw[8*n+:8] <= 8'h5a)) ?
          (h_raw[8*n+:8] | 8'h20) : h_raw[8*n+:8];
    end
  end

  // Windows that lie wholly in the stream
  wire [5:0] h_count = h_item[ANC_ITEM_LANE_LSB+PL_COUNT_LSB+:6];
  wire [3:0] h_hist_cnt = h_item[ANC_ITEM_HIST_CNT_LSB+:4];
  wire h_scan_beat = h_item[ANC_ITEM_LANE_VALID] && !h_item[ANC_ITEM_LANE_LSB+PL_TAIL_LSB];
  wire [ANC_CLASSES*32-1:0] h_mask;
  wire [PARTS*32*INDEX_W-1:0] h_index;

  genvar gc;
  genvar gk;
  genvar gp;
  genvar gr;
  genvar gq;
  generate
    for (gc = 0; gc < ANC_CLASSES; gc = gc + 1) begin : g_class
      wire [32*ANC_HASHES*INDEX_W-1:0] h_index_class;

      for (gp = 0; gp < 32; gp = gp + 1) begin : g_pos
        localparam integer WIN = (gc == 0) ? 4 : (gc == 1) ? 8 : 16;
        localparam integer FIRST = ANC_TAIL_BYTES + gp + 1 - WIN;
        localparam integer NEED = WIN - gp - 1;
        wire [8*WIN-1:0] window = h_fold[8*FIRST+:8*WIN];
        if (NEED > 0) begin : g_short
          assign h_mask[gc*32+gp] = h_scan_beat && (h_count > gp) && (h_hist_cnt >= NEED[3:0]);
        end else begin : g_whole
          assign h_mask[gc*32+gp] = h_scan_beat && (h_count > gp);
        end
        for (gk = 0; gk < ANC_HASHES; gk = gk + 1) begin : g_hash
          assign h_index[((gc*ANC_HASHES+gk)*32+gp)*INDEX_W+:INDEX_W] =
              h_index_class[(gp*ANC_HASHES+gk)*INDEX_W+:INDEX_W];
        end

        mw_anc_hash #(
            .CLASS(gc)
        ) u_hash (
            .window(window),
            .index (h_index_class[gp*ANC_HASHES*INDEX_W+:ANC_HASHES*INDEX_W])
        );
      end
    end
  endgenerate

  // Table write, registered ahead of the replicas
  reg tw_valid;
  reg [1:0] tw_class;
  reg [1:0] tw_hash;
  reg [WORD_W-1:0] tw_word;
  reg [TBL_DATA_W-1:0] tw_data;
  wire tbl_hit = tbl_valid && (tbl_id == TBL_ANC_BLOOM) && (tbl_addr[TBL_ADDR_W-1:11] == 13'd0) &&
      (tbl_addr[10:9] < 2'd3) && (tbl_addr[8:7] < 2'd3);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tw_valid <= 1'b0;
    end else begin
      tw_valid <= tbl_hit;
    end
  end

  always @(posedge clk) begin
    if (tbl_hit) begin
      tw_class <= tbl_addr[10:9];
      tw_hash  <= tbl_addr[8:7];
      tw_word  <= tbl_addr[WORD_W-1:0];
      tw_data  <= tbl_data;
    end
  end

  // Replicas: replica r looks up position phase * REPLICAS + r
  wire [PARTS*REPLICAS-1:0] b_bit;
  generate
    for (gc = 0; gc < ANC_CLASSES; gc = gc + 1) begin : g_part_class
      for (gk = 0; gk < ANC_HASHES; gk = gk + 1) begin : g_part_hash
        localparam integer PART = gc * ANC_HASHES + gk;
        wire part_wr = tw_valid && (tw_class == gc) && (tw_hash == gk);
        for (gr = 0; gr < REPLICAS; gr = gr + 1) begin : g_replica
          wire [INDEX_W-1:0] index;
          if (PHASES == 1) begin : g_direct
            assign index = h_index[(PART*32+gr)*INDEX_W+:INDEX_W];
          end else begin : g_phased
            wire [PHASES*INDEX_W-1:0] choice;
            for (gq = 0; gq < PHASES; gq = gq + 1) begin : g_choice
              assign choice[gq*INDEX_W+:INDEX_W] = h_index[(PART*32+gq*REPLICAS+gr)*INDEX_W+:INDEX_W];
            end
            assign index = choice[h_phase*INDEX_W+:INDEX_W];
          end

          mw_anc_probe u_probe (
              .clk    (clk),
              .rd_en  (h_valid),
              .index  (index),
              .hit    (b_bit[PART*REPLICAS+gr]),
              .wr_en  (part_wr),
              .wr_word(tw_word),
              .wr_data(tw_data)
          );
        end
      end
    end
  endgenerate

  // Lookup stage registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid <= 1'b0;
      b_last  <= 1'b0;
      b_phase <= {PHASE_W{1'b0}};
      b_acc   <= {(ANC_CLASSES * 32) {1'b0}};
    end else begin
      b_valid <= h_valid;
      b_last  <= h_leave;
      b_phase <= h_phase;
      if (b_valid) begin
        b_acc <= b_last ? {(ANC_CLASSES * 32) {1'b0}} : b_hits;
      end
    end
  end

  always @(posedge clk) begin
    if (h_valid) begin
      b_item <= h_item[ANC_OUT_W-1:0];
      b_mask <= h_mask;
    end
  end

  // A window hits when its bit is set in all three partitions
  wire [ANC_CLASSES*REPLICAS-1:0] b_all_set;
  generate
    for (gc = 0; gc < ANC_CLASSES; gc = gc + 1) begin : g_hit_class
      for (gr = 0; gr < REPLICAS; gr = gr + 1) begin : g_hit_replica
        assign b_all_set[gc*REPLICAS+gr] = b_bit[(gc*ANC_HASHES)*REPLICAS+gr] &&
            b_bit[(gc*ANC_HASHES+1)*REPLICAS+gr] && b_bit[(gc*ANC_HASHES+2)*REPLICAS+gr];
      end
    end
    if (PHASES == 1) begin : g_hits_direct
      always @(*) begin
        b_hits = b_acc | (b_all_set & b_mask);
      end
    end else begin : g_hits_phased
      for (gc = 0; gc < ANC_CLASSES; gc = gc + 1) begin : g_phased_class
        for (gp = 0; gp < 32; gp = gp + 1) begin : g_phased_pos
          localparam integer PHASE = gp / REPLICAS;
          localparam integer REPLICA = gp % REPLICAS;
          always @(*) begin
            b_hits[gc*32+gp] = (b_phase == PHASE[PHASE_W-1:0]) ?
                (b_all_set[gc*REPLICAS+REPLICA] && b_mask[gc*32+gp]) : b_acc[gc*32+gp];
          end
        end
      end
    end
  endgenerate

  // Output FIFO
  reg [ANC_OUT_W-1:0] out_push_data;
  always @(*) begin
    out_push_data = b_item;
    out_push_data[HITS_LSB+:PL_HITS_W] = b_hits;
  end

  mw_fifo #(
      .WIDTH(ANC_OUT_W),
      .DEPTH(OUT_DEPTH),
      .CNT_W(COUNT_W)
  ) u_out (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(b_valid && b_last),
      .wr_ready(out_wr_ready_unused),
      .wr_data (out_push_data),
      .rd_valid(out_valid),
      .rd_ready(out_ready),
      .rd_data (out_data),
      .count   (out_count)
  );

endmodule
