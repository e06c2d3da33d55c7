// Anchor scanner sequencer. It puts records and payload beats back into one
// stream (START with the tail beat, the data beats, the last beat with END) and
// owns the tail slice RAM. Every tail access happens here in stream order, so
// the newest write is the only one that needs forwarding. It also keeps the 15
// bytes before each beat and the stream offset for the hash stage.
module mw_anc_seq (
    clk,
    rst_n,
    rec_valid,
    rec_ready,
    rec_data,
    beat_valid,
    beat_ready,
    beat_data,
    item_credit,
    item_valid,
    item_data
);
  parameter integer SLOTS = 8192;

  `include "mw_stream.vh"
  `include "mw_ctx.vh"
  `include "mw_anc_defs.vh"

  input wire clk;
  input wire rst_n;

  // Records from the input queue
  input wire rec_valid;
  output wire rec_ready;
  input wire [ANC_REC_W-1:0] rec_data;

  // Payload beats from the aligner
  input wire beat_valid;
  output wire beat_ready;
  input wire [ANC_BEAT_W-1:0] beat_data;

  // Items to the hash stage
  input wire item_credit;
  output wire item_valid;
  output wire [ANC_ITEM_W-1:0] item_data;

  localparam integer SLOT_ADDR_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam integer TAIL_ENTRY_W = CX_TAIL_CNT_W + CX_TAIL_W;
  localparam [3:0] TAIL_FULL = 4'd15;

  localparam [1:0] MODE_IDLE = 2'd0;
  localparam [1:0] MODE_PACKET = 2'd1;
  localparam [1:0] MODE_AFTER = 2'd2;

  reg [1:0] seq_mode;
  reg s1_valid;
  reg s1_rec_valid;
  reg s1_beat_valid;
  reg s1_tail_beat;
  reg [ANC_REC_W-1:0] s1_rec;
  reg [ANC_BEAT_W-1:0] s1_beat;

  reg [CX_TAIL_W-1:0] seq_hist;
  reg [3:0] seq_hist_cnt;
  reg [31:0] seq_offset;
  reg [SLOT_ADDR_W-1:0] seq_pkt_slot;
  reg seq_pkt_commit;

  reg lw_valid;
  reg [SLOT_ADDR_W-1:0] lw_slot;
  reg [TAIL_ENTRY_W-1:0] lw_data;

  wire [TAIL_ENTRY_W-1:0] tail_rd_data;

  // Next item from the queues
  wire s1_emit = s1_valid && item_credit;
  wire s1_free = !s1_valid || s1_emit;
  wire [REC_TYPE_W-1:0] head_type = rec_data[ANC_REC_TYPE_LSB+:REC_TYPE_W];
  wire head_scan_start = (head_type == REC_START) && rec_data[ANC_REC_SCAN_LSB];
  wire beat_is_last = beat_data[ANC_BEAT_LAST_LSB];

  reg load_rec;
  reg load_beat;
  reg [1:0] mode_next;
  always @(*) begin
    load_rec  = 1'b0;
    load_beat = 1'b0;
    mode_next = seq_mode;
    case (seq_mode)
      MODE_PACKET: begin
        if (beat_valid) begin
          load_beat = 1'b1;
          if (beat_is_last) begin
            load_rec  = rec_valid;
            mode_next = rec_valid ? MODE_IDLE : MODE_AFTER;
          end
        end
      end
      MODE_AFTER: begin
        if (rec_valid) begin
          load_rec  = 1'b1;
          mode_next = MODE_IDLE;
        end
      end
      default: begin
        if (rec_valid) begin
          load_rec  = 1'b1;
          mode_next = head_scan_start ? MODE_PACKET : MODE_IDLE;
        end
      end
    endcase
  end

  wire s1_load = s1_free && (load_rec || load_beat);
  assign rec_ready  = s1_free && load_rec;
  assign beat_ready = s1_free && load_beat;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_mode      <= MODE_IDLE;
      s1_valid      <= 1'b0;
      s1_rec_valid  <= 1'b0;
      s1_beat_valid <= 1'b0;
      s1_tail_beat  <= 1'b0;
    end else if (s1_free) begin
      seq_mode      <= s1_load ? mode_next : seq_mode;
      s1_valid      <= s1_load;
      s1_rec_valid  <= load_rec;
      s1_beat_valid <= load_beat;
      s1_tail_beat  <= load_rec && (seq_mode == MODE_IDLE) && head_scan_start;
    end
  end

  always @(posedge clk) begin
    if (s1_free && load_rec) begin
      s1_rec <= rec_data;
    end
    if (s1_free && load_beat) begin
      s1_beat <= beat_data;
    end
  end

  // Record fields at s1
  wire [REC_DATA_W-1:0] s1_data = s1_rec[ANC_REC_DATA_LSB+:REC_DATA_W];
  wire [REC_TYPE_W-1:0] s1_type = s1_rec[ANC_REC_TYPE_LSB+:REC_TYPE_W];
  wire [SLOT_ADDR_W-1:0] s1_slot = s1_rec[ANC_REC_SLOT_LSB+:SLOT_ADDR_W];
  wire [ST_FLW_STAT_W-1:0] s1_flw_stat = s1_data[ST_FLW_STAT_LSB+:ST_FLW_STAT_W];
  wire s1_slot_valid = (s1_flw_stat == FLW_HIT) || (s1_flw_stat == FLW_FILLED) || (s1_flw_stat == FLW_NEW);
  wire s1_drop_tail = s1_data[ST_TRO_DISC_LSB] || s1_data[ST_NEWFLOW_LSB] || !s1_slot_valid;
  wire [31:0] s1_stream_off = s1_data[ST_STREAM_OFF_LSB+:32];
  wire s1_end_good = s1_data[EN_STATUS_LSB+:EN_STATUS_W] == FSTAT_GOOD;

  // Tail of the slot, with the newest write forwarded
  wire [TAIL_ENTRY_W-1:0] tail_now = (lw_valid && (lw_slot == s1_slot)) ? lw_data : tail_rd_data;
  wire [3:0] tail_cnt = s1_drop_tail ? 4'd0 : tail_now[3:0];
  reg [CX_TAIL_W-1:0] tail_bytes;
  integer i;
  always @(*) begin
    for (i = 0; i < ANC_TAIL_BYTES; i = i + 1) begin
      tail_bytes[8*i+:8] = (i < tail_cnt) ? tail_now[CX_TAIL_CNT_W+8*i+:8] : 8'd0;
    end
  end
  wire [3:0] tail_gap = TAIL_FULL - tail_cnt;
  wire [CX_TAIL_W-1:0] tail_hist = tail_bytes << {tail_gap, 3'd0};

  // History after the beat at s1
  wire [5:0] beat_cnt = s1_beat[ANC_BEAT_COUNT_LSB+:6];
  wire [255:0] beat_bytes = s1_beat[ANC_BEAT_BYTES_LSB+:256];
  wire [375:0] hist_join = {beat_bytes, seq_hist};
  reg [CX_TAIL_W-1:0] hist_shifted;
  integer m;
  always @(*) begin
    for (m = 0; m < ANC_TAIL_BYTES; m = m + 1) begin
      hist_shifted[8*m+:8] = hist_join[{m[5:0]+beat_cnt, 3'd0}+:8];
    end
  end
  wire [CX_TAIL_W-1:0] hist_after = s1_beat_valid ? hist_shifted : seq_hist;
  wire [6:0] hist_sum = {3'd0, seq_hist_cnt} + {1'b0, beat_cnt};
  wire [3:0] hist_cnt_after = !s1_beat_valid ? seq_hist_cnt :
      (hist_sum > {3'd0, TAIL_FULL}) ? TAIL_FULL : hist_sum[3:0];

  // Tail written back at a good END
  wire [3:0] new_gap = TAIL_FULL - hist_cnt_after;
  wire [CX_TAIL_W-1:0] new_tail = hist_after >> {new_gap, 3'd0};

  // Tail RAM
  wire s1_is_end = s1_rec_valid && (s1_type == REC_END);
  wire commit_wr = s1_emit && s1_is_end && s1_rec[ANC_REC_SCAN_LSB] && s1_end_good && seq_pkt_commit;
  wire fill_wr = s1_emit && s1_rec_valid && (s1_type == REC_FILL);
  wire tail_wr_en = commit_wr || fill_wr;
  wire [SLOT_ADDR_W-1:0] tail_wr_addr = fill_wr ? s1_slot : seq_pkt_slot;
  wire [TAIL_ENTRY_W-1:0] tail_wr_data = fill_wr ?
      {s1_data[CX_TAIL_LSB+:CX_TAIL_W], s1_data[CX_TAIL_CNT_LSB+:CX_TAIL_CNT_W]} : {new_tail, hist_cnt_after};

  mw_ram_1r1w #(
      .WIDTH (TAIL_ENTRY_W),
      .DEPTH (SLOTS),
      .ADDR_W(SLOT_ADDR_W)
  ) u_tail (
      .clk    (clk),
      .rd_en  (s1_free && load_rec),
      .rd_addr(rec_data[ANC_REC_SLOT_LSB+:SLOT_ADDR_W]),
      .rd_data(tail_rd_data),
      .wr_en  (tail_wr_en),
      .wr_addr(tail_wr_addr),
      .wr_data(tail_wr_data)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lw_valid <= 1'b0;
    end else if (tail_wr_en) begin
      lw_valid <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (tail_wr_en) begin
      lw_slot <= tail_wr_addr;
      lw_data <= tail_wr_data;
    end
  end

  // Packet state: history, offset, slot
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_hist_cnt   <= 4'd0;
      seq_offset     <= 32'd0;
      seq_pkt_commit <= 1'b0;
      seq_pkt_slot   <= {SLOT_ADDR_W{1'b0}};
    end else if (s1_emit) begin
      if (s1_tail_beat) begin
        seq_hist_cnt   <= tail_cnt;
        seq_offset     <= s1_stream_off;
        seq_pkt_commit <= s1_slot_valid;
        seq_pkt_slot   <= s1_slot;
      end else if (s1_beat_valid) begin
        seq_hist_cnt <= hist_cnt_after;
        seq_offset   <= seq_offset + {26'd0, beat_cnt};
      end
    end
  end

  always @(posedge clk) begin
    if (s1_emit) begin
      if (s1_tail_beat) begin
        seq_hist <= tail_hist;
      end else if (s1_beat_valid) begin
        seq_hist <= hist_after;
      end
    end
  end

  // Outgoing record, with the tail put into an EVICT
  reg [REC_DATA_W-1:0] out_data;
  always @(*) begin
    out_data = s1_data;
    if (s1_type == REC_EVICT) begin
      out_data[CX_TAIL_CNT_LSB+:CX_TAIL_CNT_W] = tail_now[3:0];
      out_data[CX_TAIL_LSB+:CX_TAIL_W] = tail_now[TAIL_ENTRY_W-1:CX_TAIL_CNT_W];
    end
  end

  // Outgoing lane beat
  wire [PL_W-1:0] out_lane;
  assign out_lane[PL_BYTES_LSB+:PL_BYTES_W] = s1_tail_beat ? {136'd0, tail_bytes} : beat_bytes;
  assign out_lane[PL_COUNT_LSB+:PL_COUNT_W] = s1_tail_beat ? {2'd0, tail_cnt} : beat_cnt;
  assign out_lane[PL_OFF_LSB+:32] = s1_tail_beat ? (s1_stream_off - {28'd0, tail_cnt}) : seq_offset;
  assign out_lane[PL_HITS_LSB+:PL_HITS_W] = {PL_HITS_W{1'b0}};
  assign out_lane[PL_TAIL_LSB] = s1_tail_beat;
  assign out_lane[PL_LAST_LSB] = !s1_tail_beat && s1_beat[ANC_BEAT_LAST_LSB];

  assign item_valid = s1_emit;
  assign item_data[ANC_REC_DATA_LSB+:REC_DATA_W] = out_data;
  assign item_data[ANC_REC_TYPE_LSB+:(ANC_REC_CTL_W-REC_DATA_W)] =
      s1_rec[ANC_REC_TYPE_LSB+:(ANC_REC_CTL_W-REC_DATA_W)];
  assign item_data[ANC_ITEM_CTL_VALID] = s1_rec_valid;
  assign item_data[ANC_ITEM_LANE_VALID] = s1_tail_beat || s1_beat_valid;
  assign item_data[ANC_ITEM_LANE_LSB+:PL_W] = out_lane;
  assign item_data[ANC_ITEM_HIST_LSB+:CX_TAIL_W] = seq_hist;
  assign item_data[ANC_ITEM_HIST_CNT_LSB+:4] = seq_hist_cnt;

endmodule
