// Exact verifier. Payload beats from mw_anc go into a 4 KiB ring and their
// hit vectors, turned into candidate start vectors, into a FIFO. Candidates
// enter a 64-entry queue in start-offset order, take a CRC-indexed anchor
// lookup and then walk the pattern tree one fragment at a time in two
// compare lanes. They retire in queue order, so events leave sorted by start,
// and a packet's END leaves after the last of its candidates. A candidate
// still open at the end of a TCP segment is saved as a pending chain of its
// flow's cache slot and re-enters the queue ahead of the next in-order
// segment's own candidates.
module mw_ver (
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
    dn_ctl_valid,
    dn_type,
    dn_slot,
    dn_flow,
    dn_tag,
    dn_data,
    dn_lane_valid,
    dn_lane,
    tbl_valid,
    tbl_id,
    tbl_bank,
    tbl_addr,
    tbl_data,
    init_done,
    evt
);
  parameter integer SLOTS = 8192;
  parameter integer NODES = 49152;
  parameter integer QUALS = 16384;

  `include "mw_stream.vh"
  `include "mw_ctx.vh"
  `include "mw_tbl.vh"

  input wire clk;
  input wire rst_n;

  // Records and payload beats from mw_anc
  input wire up_valid;
  output wire up_ready;
  input wire up_ctl_valid;
  input wire [REC_TYPE_W-1:0] up_type;
  input wire [REC_SLOT_W-1:0] up_slot;
  input wire [REC_FLOW_W-1:0] up_flow;
  input wire [REC_TAG_W-1:0] up_tag;
  input wire [REC_DATA_W-1:0] up_data;
  input wire up_lane_valid;
  input wire [PL_W-1:0] up_lane;

  // Records and content events to mw_rul
  output wire dn_valid;
  input wire dn_ready;
  output wire dn_ctl_valid;
  output wire [REC_TYPE_W-1:0] dn_type;
  output wire [REC_SLOT_W-1:0] dn_slot;
  output wire [REC_FLOW_W-1:0] dn_flow;
  output wire [REC_TAG_W-1:0] dn_tag;
  output wire [REC_DATA_W-1:0] dn_data;
  output wire dn_lane_valid;
  output wire [MT_W-1:0] dn_lane;

  // Table writes
  input wire tbl_valid;
  input wire [TBL_ID_W-1:0] tbl_id;
  input wire tbl_bank;
  input wire [TBL_ADDR_W-1:0] tbl_addr;
  input wire [TBL_DATA_W-1:0] tbl_data;

  output wire init_done;
  output wire [6:0] evt;


  localparam integer POS_W = 13;
  localparam integer PKT_SEQ_W = 4;
  localparam integer SEQS = 16;
  localparam integer NODE_W = 16;
  localparam integer CHAIN_SLICE_W = CX_CHAINS_LSB + CX_CHAIN_N * CX_CHAIN_W - CX_CHAIN_CNT_LSB;
  localparam integer CHAINS_W = CX_CHAIN_N * CX_CHAIN_W;
  localparam [7:0] PROTO_TCP = 8'd6;
  localparam integer REC_W = REC_TYPE_W + REC_SLOT_W + REC_FLOW_W + REC_TAG_W + REC_DATA_W;
  localparam integer OUT_W = 1 + REC_W + 1 + MT_W;
  localparam integer REC_DEPTH = 32;
  localparam [5:0] REC_ROOM = 6'd29;
  localparam [4:0] PKT_LIMIT = 5'd14;
  localparam [POS_W-1:0] RING_SPAN = 13'd4032;
  localparam [31:0] LEAD_MAX = 32'd15;

  // Start of operation
  reg running;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end
  assign init_done = running;

  // Input beat
  wire up_fire = up_valid && up_ready;
  wire ctl_fire = up_fire && up_ctl_valid;
  wire lane_fire = up_fire && up_lane_valid;
  wire is_start = ctl_fire && (up_type == REC_START);
  wire is_end = ctl_fire && (up_type == REC_END);
  wire is_fill = ctl_fire && (up_type == REC_FILL);
  wire is_evict = ctl_fire && (up_type == REC_EVICT);

  wire [255:0] lane_bytes = up_lane[PL_BYTES_LSB+:PL_BYTES_W];
  wire [5:0] lane_count = up_lane[PL_COUNT_LSB+:PL_COUNT_W];
  wire [31:0] lane_off = up_lane[PL_OFF_LSB+:32];
  wire [PL_HITS_W-1:0] lane_hits = up_lane[PL_HITS_LSB+:PL_HITS_W];
  wire lane_last = up_lane[PL_LAST_LSB];
  wire lane_tail = up_lane[PL_TAIL_LSB];

  // Input packet state
  reg [PKT_SEQ_W-1:0] in_seq;
  reg in_open;
  reg in_sealed;
  reg in_first;
  reg [31:0] in_first_off;
  reg [31:0] in_end_off;
  wire [PKT_SEQ_W-1:0] beat_seq = is_start ? (in_seq + 1'b1) : in_seq;
  wire beat_first = is_start || in_first;
  wire sealed_now = !is_start && in_sealed;

  wire [POS_W-1:0] wr_pos;
  wire [5:0] ring_count = lane_fire ? lane_count : 6'd0;
  wire lane_seal = lane_fire && lane_last;
  wire end_seal = is_end && !sealed_now && !lane_seal;
  wire ring_seal = lane_seal || end_seal;
  wire [POS_W-1:0] beat_end_ring = wr_pos + {{(POS_W - 6) {1'b0}}, ring_count};
  wire [31:0] beat_end_off = lane_fire ? (lane_off + {26'd0, lane_count}) : in_end_off;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_seq    <= {PKT_SEQ_W{1'b1}};
      in_open   <= 1'b0;
      in_sealed <= 1'b0;
      in_first  <= 1'b0;
    end else begin
      if (is_start) begin
        in_seq <= beat_seq;
      end
      if (is_end) begin
        in_open <= 1'b0;
      end else if (is_start) begin
        in_open <= 1'b1;
      end
      if (ring_seal) begin
        in_sealed <= 1'b1;
      end else if (is_start) begin
        in_sealed <= 1'b0;
      end
      if (lane_fire) begin
        in_first <= 1'b0;
      end else if (is_start) begin
        in_first <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (lane_fire && beat_first) begin
      in_first_off <= lane_off;
    end
    if (lane_fire) begin
      in_end_off <= beat_end_off;
    end
  end

  // Candidate starts of the beat, bit i for the start at offset - 15 + i
  wire [31:0] lead_full = lane_off - in_first_off;
  wire [3:0] lead = beat_first ? 4'd0 : ((lead_full >= LEAD_MAX) ? 4'd15 : lead_full[3:0]);
  reg [143:0] starts;
  integer lead_floor;
  integer c;
  integer i;
  integer p;
  always @* begin
    starts = 144'd0;
    lead_floor = 15 - {28'd0, lead};
    for (c = 0; c < 3; c = c + 1) begin
      for (i = 0; i < 48; i = i + 1) begin
        p = i - 16 + (4 << c);
        if ((p >= 0) && (p < 32)) begin
          starts[48*c+i] = lane_hits[32*c+p] && (p < lane_count) && (i >= lead_floor);
        end
      end
    end
  end

  wire beat_has_starts = lane_fire && (starts != 144'd0);
  wire hit_push = beat_has_starts || is_end;
  wire [200:0] hit_entry = {
    is_end,
    beat_has_starts,
    beat_seq,
    beat_has_starts ? lane_off : beat_end_off,
    beat_has_starts ? wr_pos : beat_end_ring,
    beat_has_starts ? lane_count : 6'd0,
    beat_has_starts ? starts : 144'd0
  };

  // Chain state of the packet at START. A packet carries chains when it is a
  // scanned TCP segment with new bytes in a valid slot, and it drops the
  // saved ones after a discontinuity, a new flow or an epoch change.
  wire [ST_FLW_STAT_W-1:0] start_flw = up_data[ST_FLW_STAT_LSB+:ST_FLW_STAT_W];
  wire start_slot_ok = (start_flw == FLW_HIT) || (start_flw == FLW_FILLED) || (start_flw == FLW_NEW);
  wire start_scan = (up_data[ST_TRO_ACT_LSB+:ST_TRO_ACT_W] == TRO_SCAN);
  wire start_tcp = (up_data[ST_PROTO_LSB+:8] == PROTO_TCP);
  wire start_bytes = (up_data[ST_SCAN_LEN_LSB+:LEN_W] != {LEN_W{1'b0}});
  wire start_carry = start_scan && start_slot_ok && start_tcp && start_bytes;
  wire start_fresh = up_data[ST_TRO_DISC_LSB] || up_data[ST_EPOCH_CHG_LSB];
  wire start_new = up_data[ST_NEWFLOW_LSB];

  // Packets by sequence number
  reg [SEQS-1:0] pkt_epoch;
  reg [SEQS-1:0] pkt_carry;
  reg [SEQS-1:0] pkt_fresh;
  reg [SEQS-1:0] pkt_new;
  reg [SEQS-1:0] pkt_good;
  reg [SEQS-1:0] pkt_ovf;
  reg [SEQS-1:0] pkt_live;
  reg [SEQS-1:0] pkt_beat;
  reg [SEQS-1:0] pkt_resumed;
  reg [SEQS-1:0] pkt_marked;
  reg [SEQS*SEQS-1:0] pkt_wait;
  reg [SEQS*REC_SLOT_W-1:0] pkt_slot;
  reg [SEQS*POS_W-1:0] pkt_seg_ring;
  reg [SEQS*32-1:0] pkt_seg_off;
  reg [SEQS-1:0] pkt_ended;
  reg [SEQS-1:0] pkt_cut;
  reg [SEQS-1:0] pkt_hits;
  reg [SEQS-1:0] pkt_zero;
  reg [SEQS*POS_W-1:0] pkt_end_ring;

  wire retire_valid;
  wire retire_false;
  wire retire_cut;
  wire [PKT_SEQ_W-1:0] retire_seq;
  wire [NODE_W-1:0] retire_node;
  wire [4:0] retire_done;
  wire retire_raw;
  wire retire_chain;
  wire retire_ovf;
  reg cw_valid;
  reg [PKT_SEQ_W-1:0] cw_seq;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pkt_ended <= {SEQS{1'b0}};
      pkt_cut   <= {SEQS{1'b0}};
      pkt_hits  <= {SEQS{1'b0}};
    end else begin
      if (is_start) begin
        pkt_ended[beat_seq] <= 1'b0;
        pkt_cut[beat_seq]   <= 1'b0;
        pkt_hits[beat_seq]  <= 1'b0;
      end
      if (beat_has_starts) begin
        pkt_hits[beat_seq] <= 1'b1;
      end
      if (ring_seal) begin
        pkt_ended[beat_seq] <= 1'b1;
      end
      if (retire_valid && retire_cut && !pkt_carry[retire_seq]) begin
        pkt_cut[retire_seq] <= 1'b1;
      end
    end
  end

  // Slots with a packet whose chains are not yet written back
  integer w;
  integer wait_row;
  reg [SEQS-1:0] slot_busy;
  always @* begin
    for (w = 0; w < SEQS; w = w + 1) begin
      slot_busy[w] = pkt_live[w] && (pkt_slot[REC_SLOT_W*w+:REC_SLOT_W] == up_slot);
    end
  end

  wire [SEQS-1:0] cw_done = cw_valid ? ({{(SEQS - 1) {1'b0}}, 1'b1} << cw_seq) : {SEQS{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pkt_live <= {SEQS{1'b0}};
      pkt_wait <= {(SEQS * SEQS) {1'b0}};
      pkt_beat <= {SEQS{1'b0}};
      pkt_ovf  <= {SEQS{1'b0}};
    end else begin
      // A packet's wait bits clear as the older packets write back, so a
      // reused sequence number is never waited on.
      if (cw_valid) begin
        pkt_live[cw_seq] <= 1'b0;
        for (wait_row = 0; wait_row < SEQS; wait_row = wait_row + 1) begin
          pkt_wait[SEQS*wait_row+{28'd0, cw_seq}] <= 1'b0;
        end
      end
      if (is_start) begin
        pkt_wait[SEQS*beat_seq+:SEQS] <= slot_busy & ~cw_done;
        pkt_live[beat_seq] <= 1'b1;
        pkt_ovf[beat_seq] <= 1'b0;
        pkt_beat[beat_seq] <= 1'b0;
      end
      if (lane_fire) begin
        pkt_beat[beat_seq] <= 1'b1;
      end
      if (retire_ovf) begin
        pkt_ovf[retire_seq] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (is_start) begin
      pkt_carry[beat_seq] <= start_carry;
      pkt_fresh[beat_seq] <= start_fresh;
      pkt_new[beat_seq] <= start_new;
      pkt_good[beat_seq] <= 1'b0;
      pkt_slot[REC_SLOT_W*beat_seq+:REC_SLOT_W] <= up_slot;
    end
    if (is_end) begin
      pkt_good[beat_seq] <= (up_data[EN_STATUS_LSB+:EN_STATUS_W] == FSTAT_GOOD);
    end
    if (lane_fire && beat_first) begin
      pkt_seg_ring[POS_W*beat_seq+:POS_W] <= lane_tail ? beat_end_ring : wr_pos;
      pkt_seg_off[32*beat_seq+:32] <= lane_tail ? beat_end_off : lane_off;
    end
  end

  always @(posedge clk) begin
    if (is_start) begin
      pkt_epoch[beat_seq] <= up_data[ST_EPOCH_LSB];
    end
    if (ring_seal) begin
      pkt_end_ring[POS_W*beat_seq+:POS_W] <= beat_end_ring;
    end
  end

  // Payload ring
  wire [2:0] ring_rd_en;
  wire [3*POS_W-1:0] ring_rd_pos;
  wire [3*264-1:0] ring_window;

  mw_ver_ring #(
      .POS_W(POS_W)
  ) u_ring (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (lane_fire || end_seal),
      .in_bytes (lane_bytes),
      .in_count (ring_count),
      .in_seal  (ring_seal),
      .wr_pos   (wr_pos),
      .rd_en    (ring_rd_en),
      .rd_pos   (ring_rd_pos),
      .rd_window(ring_window)
  );

  wire [POS_W-1:0] commit_pos = {wr_pos[POS_W-1:5], 5'd0};

  // Extraction
  wire hit_ready;
  wire ext_valid;
  wire ext_ready;
  wire ext_marker;
  wire [PKT_SEQ_W-1:0] ext_seq;
  wire [1:0] ext_class;
  wire [31:0] ext_off;
  wire [POS_W-1:0] ext_ring;
  wire extract_busy;
  wire [POS_W-1:0] extract_base;

  mw_ver_extract #(
      .POS_W(POS_W),
      .SEQ_W(PKT_SEQ_W)
  ) u_extract (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid  (hit_push),
      .push_ready  (hit_ready),
      .push_data   (hit_entry),
      .in_end_off  (in_end_off),
      .in_seq      (in_seq),
      .in_open     (in_open),
      .alloc_valid (ext_valid),
      .alloc_ready (ext_ready),
      .seq_ready   (pkt_resumed),
      .alloc_marker(ext_marker),
      .alloc_seq   (ext_seq),
      .alloc_class (ext_class),
      .alloc_off   (ext_off),
      .alloc_ring  (ext_ring),
      .busy        (extract_busy),
      .base_ring   (extract_base)
  );

  // Chain slice RAM, one entry per cache slot
  reg [PKT_SEQ_W-1:0] rs_seq;
  wire [PKT_SEQ_W-1:0] rs_next = rs_seq + 1'b1;
  wire [PKT_SEQ_W-1:0] rs_after = rs_seq + {{(PKT_SEQ_W - 2) {1'b0}}, 2'd2};
  wire [CHAIN_SLICE_W-1:0] chain_read;
  wire resume_read;
  wire resume_ahead;
  wire [PKT_SEQ_W-1:0] resume_seq = resume_ahead ? rs_after : rs_next;
  wire [REC_SLOT_W-1:0] resume_slot = pkt_slot[REC_SLOT_W*resume_seq+:REC_SLOT_W];
  reg [CHAIN_SLICE_W-1:0] cw_entry;
  reg cw_write;
  wire [CHAIN_SLICE_W-1:0] fill_entry = up_data[CX_CHAIN_CNT_LSB+:CHAIN_SLICE_W];
  wire chain_wr_en = (cw_valid && cw_write) || is_fill;
  wire [REC_SLOT_W-1:0] chain_wr_slot = cw_valid ? pkt_slot[REC_SLOT_W*cw_seq+:REC_SLOT_W] : up_slot;
  wire [CHAIN_SLICE_W-1:0] chain_wr_data = cw_valid ? cw_entry : fill_entry;

  mw_ram_1r1w #(
      .WIDTH (CHAIN_SLICE_W),
      .DEPTH (SLOTS),
      .ADDR_W(REC_SLOT_W)
  ) u_chains (
      .clk    (clk),
      .rd_en  (is_evict || resume_read),
      .rd_addr(is_evict ? up_slot : resume_slot),
      .rd_data(chain_read),
      .wr_en  (chain_wr_en),
      .wr_addr(chain_wr_slot),
      .wr_data(chain_wr_data)
  );

  // Resume. A carrying packet waits until the older packets of its slot have
  // written their chains back and its first beat is in, and reads the slot.
  // Once the previous packet's marker is in the queue, each saved chain goes
  // into the queue, or is dropped. The packet's own entries follow. The read
  // for the packet after is issued in the cycle the current one finishes, so
  // back-to-back small segments resume one a cycle and not one in two.
  localparam [1:0] RS_IDLE = 2'd0;
  localparam [1:0] RS_READ = 2'd1;
  localparam [1:0] RS_SEND = 2'd2;

  reg [1:0] rs_state;
  reg [2:0] rs_left;
  reg [2:0] rs_index;
  reg rs_drop;
  reg [CHAINS_W-1:0] rs_chains;

  // A write-back in this cycle no longer holds its slot's next packet, whose
  // read then takes the written entry from the bypass below. Nor does an older
  // packet that cannot change the slot's entry: one that carries no chains, or
  // one that read a count of 0 and has ended without a candidate start, since
  // it writes back a count of 0 or nothing.
  wire [SEQS-1:0] pkt_clear = ~pkt_carry | (pkt_ended & ~pkt_hits & pkt_zero);
  wire [SEQS-1:0] wait_mask = ~cw_done & ~pkt_clear;
  wire rs_ready = (rs_state == RS_IDLE) && pkt_live[rs_next];
  wire rs_waits = ((pkt_wait[SEQS*rs_next+:SEQS] & wait_mask) != {SEQS{1'b0}});
  wire rs_carry = pkt_carry[rs_next];
  wire resume_now = rs_ready && rs_carry && pkt_beat[rs_next] && !rs_waits && !is_evict;
  wire rs_pass = rs_ready && !rs_carry;

  // The RAM returns the old entry for a read in the cycle of its write, so a
  // resume read that meets its slot's write-back takes the entry written.
  wire cw_same_slot = cw_valid && cw_write && (pkt_slot[REC_SLOT_W*cw_seq+:REC_SLOT_W] == resume_slot);
  reg rs_bypass;
  reg [CHAIN_SLICE_W-1:0] rs_bypass_entry;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_bypass <= 1'b0;
    end else if (resume_read) begin
      rs_bypass <= cw_same_slot;
    end
  end

  always @(posedge clk) begin
    if (resume_read) begin
      rs_bypass_entry <= cw_entry;
    end
  end

  wire [CHAIN_SLICE_W-1:0] resume_entry = rs_bypass ? rs_bypass_entry : chain_read;
  wire [2:0] read_count = resume_entry[CX_CHAIN_CNT_W-1:0];
  wire [2:0] read_valid = (read_count > 3'd4) ? 3'd4 : read_count;
  wire [CX_CHAIN_W-1:0] rs_chain = rs_chains[CX_CHAIN_W*rs_index[1:0]+:CX_CHAIN_W];
  wire [4:0] rs_skip_bytes = rs_chain[CX_CHAIN_DONE_LSB+:CX_CHAIN_DONE_W];
  wire [POS_W-1:0] rs_ring = pkt_seg_ring[POS_W*rs_next+:POS_W] - {{(POS_W - 5) {1'b0}}, rs_skip_bytes};
  wire [31:0] rs_off = pkt_seg_off[32*rs_next+:32] - {27'd0, rs_skip_bytes};
  wire rs_sending = (rs_state == RS_SEND) && (rs_left != 3'd0) && pkt_marked[rs_seq];
  wire rs_alloc = rs_sending && !rs_drop;
  wire queue_ready;
  wire rs_step = rs_sending && (rs_drop || queue_ready);

  wire [2:0] rs_total = pkt_new[rs_next] ? 3'd0 : read_valid;
  wire rs_finish = ((rs_state == RS_READ) && (rs_total == 3'd0)) ||
      ((rs_state == RS_SEND) && ((rs_left == 3'd0) || (rs_step && (rs_left == 3'd1)))) || rs_pass;

  // Read ahead for the packet after
  wire rs_after_waits = ((pkt_wait[SEQS*rs_after+:SEQS] & wait_mask) != {SEQS{1'b0}});
  assign resume_ahead = rs_finish && pkt_live[rs_after] && pkt_carry[rs_after] &&
      pkt_beat[rs_after] && !rs_after_waits && !is_evict;
  assign resume_read = resume_now || resume_ahead;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_state <= RS_IDLE;
      rs_seq   <= {PKT_SEQ_W{1'b1}};
      rs_left  <= 3'd0;
      rs_index <= 3'd0;
    end else begin
      if (rs_finish) begin
        rs_state <= resume_ahead ? RS_READ : RS_IDLE;
        rs_seq   <= rs_next;
      end else if (rs_state == RS_READ) begin
        rs_state <= RS_SEND;
        rs_left  <= rs_total;
        rs_index <= 3'd0;
      end else if (resume_now) begin
        rs_state <= RS_READ;
      end
      if ((rs_state == RS_SEND) && rs_step) begin
        rs_left  <= rs_left - 3'd1;
        rs_index <= rs_index + 3'd1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pkt_zero <= {SEQS{1'b0}};
    end else begin
      if (is_start) begin
        pkt_zero[beat_seq] <= 1'b0;
      end
      if (rs_state == RS_READ) begin
        pkt_zero[rs_next] <= (read_count == 3'd0);
      end
    end
  end

  always @(posedge clk) begin
    if (rs_state == RS_READ) begin
      rs_chains <= resume_entry[CX_CHAINS_LSB-CX_CHAIN_CNT_LSB+:CHAINS_W];
      rs_drop   <= pkt_fresh[rs_next];
    end
  end

  // Queue allocation: resumed chains, or the extractor's entries
  wire alloc_valid = rs_alloc || ext_valid;
  assign ext_ready = queue_ready && !rs_alloc;
  wire alloc_marker = !rs_alloc && ext_marker;
  wire [PKT_SEQ_W-1:0] alloc_seq = rs_alloc ? rs_next : ext_seq;
  wire [1:0] alloc_class = ext_class;
  wire [31:0] alloc_off = rs_alloc ? rs_off : ext_off;
  wire [POS_W-1:0] alloc_ring = rs_alloc ? rs_ring : ext_ring;
  wire [NODE_W-1:0] alloc_node = rs_chain[CX_CHAIN_NODE_LSB+:NODE_W];
  wire unused_chain_bits = ^rs_chain;
  wire alloc_raw = rs_chain[CX_CHAIN_RAW_LSB];

  // Register slice in front of the queue, because the extractor's pick and the queue's write
  // did not fit in one cycle. The slice keeps the order of the allocation above, so a packet's
  // resumed chains still follow the previous packet's marker.
  localparam integer ALLOC_W = 1 + PKT_SEQ_W + 2 + 32 + POS_W + 1 + NODE_W + 5 + 1;
  wire slot_valid;
  wire slot_ready;
  wire slot_marker;
  wire [PKT_SEQ_W-1:0] slot_seq;
  wire [1:0] slot_class;
  wire [31:0] slot_off;
  wire [POS_W-1:0] slot_ring;
  wire slot_resume;
  wire [NODE_W-1:0] slot_node;
  wire [4:0] slot_skip;
  wire slot_raw;

  mw_skid #(
      .WIDTH(ALLOC_W)
  ) u_alloc_slice (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(alloc_valid),
      .in_ready(queue_ready),
      .in_data({
        alloc_marker,
        alloc_seq,
        alloc_class,
        alloc_off,
        alloc_ring,
        rs_alloc,
        alloc_node,
        rs_skip_bytes,
        alloc_raw
      }),
      .out_valid(slot_valid),
      .out_ready(slot_ready),
      .out_data({
        slot_marker,
        slot_seq,
        slot_class,
        slot_off,
        slot_ring,
        slot_resume,
        slot_node,
        slot_skip,
        slot_raw
      })
  );

  // Packets whose resumed chains have passed into the slice, and packets whose marker has
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pkt_resumed <= {SEQS{1'b0}};
      pkt_marked  <= {SEQS{1'b1}};
    end else begin
      if (is_start) begin
        pkt_resumed[beat_seq] <= 1'b0;
        pkt_marked[beat_seq]  <= 1'b0;
      end
      if (rs_finish) begin
        pkt_resumed[rs_next] <= 1'b1;
      end
      if (alloc_valid && queue_ready && alloc_marker) begin
        pkt_marked[alloc_seq] <= 1'b1;
      end
    end
  end


  // Candidate queue
  wire root_valid;
  wire [5:0] root_idx;
  wire [POS_W-1:0] root_ring;
  wire [1:0] root_class;
  wire [PKT_SEQ_W-1:0] root_seq;
  wire rres_valid;
  wire [5:0] rres_idx;
  wire rres_hit;
  wire [NODE_W-1:0] rres_node;
  wire [1:0] lane_valid;
  wire [11:0] lane_idx;
  wire [2*NODE_W-1:0] lane_node;
  wire [21:0] lane_pos;
  wire [2*POS_W-1:0] lane_ring;
  wire [2*PKT_SEQ_W-1:0] lane_seq;
  wire [15:0] lane_pred;
  wire [1:0] lane_root;
  wire [1:0] lane_raw;
  wire [1:0] lane_hold;
  wire [1:0] lres_event_busy;
  wire [1:0] lres_valid;
  wire [11:0] lres_idx;
  wire [1:0] lres_end;
  wire [27:0] lres_content;
  wire [21:0] lres_depth;
  wire [1:0] lres_stay;
  wire [1:0] lres_park;
  wire [1:0] lres_cont;
  wire [2*NODE_W-1:0] lres_next;
  wire [1:0] lres_raw;
  wire [1:0] lres_cut;
  wire [9:0] lres_done;
  wire [1:0] lane_resume;
  wire [9:0] lane_skip;
  wire [2*NODE_W-1:0] lres_self_node;
  wire [21:0] lres_self_pos;
  wire [15:0] lres_self_pred;
  wire [1:0] lres_self_root;
  wire [1:0] lres_self_raw;
  wire [1:0] lane_qmode;
  wire [27:0] lane_qual;
  wire [21:0] lane_qdepth;
  wire [11:0] lane_qchecked;
  wire [1:0] lane_qdone;
  wire [1:0] lane_qpass;
  wire [1:0] lres_qualify;
  wire [27:0] lres_qual;
  wire [1:0] lres_qstep;
  wire [1:0] lres_qfound;
  wire [1:0] lres_qmore;
  wire [1:0] lres_qretry;
  wire [11:0] lres_qchecked;
  wire [2*POS_W-1:0] lres_qneed;
  wire head_event;
  wire [13:0] head_content;
  wire [31:0] head_end_off;
  wire [PKT_SEQ_W-1:0] head_seq;
  wire event_take;
  wire marker_done;
  wire queue_occupied;
  wire [POS_W-1:0] queue_head_ring;
  wire [5:0] queue_head_index;

  mw_ver_queue #(
      .POS_W (POS_W),
      .SEQ_W (PKT_SEQ_W),
      .NODE_W(NODE_W)
  ) u_queue (
      .clk            (clk),
      .rst_n          (rst_n),
      .alloc_valid    (slot_valid),
      .alloc_ready    (slot_ready),
      .alloc_marker   (slot_marker),
      .alloc_seq      (slot_seq),
      .alloc_class    (slot_class),
      .alloc_off      (slot_off),
      .alloc_ring     (slot_ring),
      .alloc_resume   (slot_resume),
      .alloc_node     (slot_node),
      .alloc_skip     (slot_skip),
      .alloc_raw      (slot_raw),
      .commit_pos     (commit_pos),
      .pkt_ended      (pkt_ended),
      .root_valid     (root_valid),
      .root_idx       (root_idx),
      .root_ring      (root_ring),
      .root_class     (root_class),
      .root_seq       (root_seq),
      .rres_valid     (rres_valid),
      .rres_idx       (rres_idx),
      .rres_hit       (rres_hit),
      .rres_node      (rres_node),
      .lane_valid     (lane_valid),
      .lane_idx       (lane_idx),
      .lane_node      (lane_node),
      .lane_pos       (lane_pos),
      .lane_ring      (lane_ring),
      .lane_seq       (lane_seq),
      .lane_pred      (lane_pred),
      .lane_root      (lane_root),
      .lane_raw       (lane_raw),
      .lane_resume    (lane_resume),
      .lane_skip      (lane_skip),
      .lane_hold      (lane_hold),
      .lres_event_busy(lres_event_busy),
      .lres_valid     (lres_valid),
      .lres_idx       (lres_idx),
      .lres_end       (lres_end),
      .lres_content   (lres_content),
      .lres_depth     (lres_depth),
      .lres_stay      (lres_stay),
      .lres_park      (lres_park),
      .lres_cont      (lres_cont),
      .lres_next      (lres_next),
      .lres_raw       (lres_raw),
      .lres_cut       (lres_cut),
      .lres_done      (lres_done),
      .lres_self_node (lres_self_node),
      .lres_self_pos  (lres_self_pos),
      .lres_self_pred (lres_self_pred),
      .lres_self_root (lres_self_root),
      .lres_self_raw  (lres_self_raw),
      .lane_qmode     (lane_qmode),
      .lane_qual      (lane_qual),
      .lane_qdepth    (lane_qdepth),
      .lane_qchecked  (lane_qchecked),
      .lane_qdone     (lane_qdone),
      .lane_qpass     (lane_qpass),
      .lres_qualify   (lres_qualify),
      .lres_qual      (lres_qual),
      .lres_qstep     (lres_qstep),
      .lres_qfound    (lres_qfound),
      .lres_qmore     (lres_qmore),
      .lres_qretry    (lres_qretry),
      .lres_qchecked  (lres_qchecked),
      .lres_qneed     (lres_qneed),
      .head_event     (head_event),
      .head_content   (head_content),
      .head_end_off   (head_end_off),
      .head_seq       (head_seq),
      .event_take     (event_take),
      .marker_done    (marker_done),
      .retire_valid   (retire_valid),
      .retire_false   (retire_false),
      .retire_cut     (retire_cut),
      .retire_seq     (retire_seq),
      .retire_node    (retire_node),
      .retire_done    (retire_done),
      .retire_raw     (retire_raw),
      .occupied       (queue_occupied),
      .head_ring      (queue_head_ring),
      .head_index     (queue_head_index)
  );

  // Table writes
  wire unused_table_bits = ^{tbl_addr[TBL_ADDR_W-1:17], tbl_data[TBL_DATA_W-1:VN_W]};
  wire index_write = tbl_valid && (tbl_id == TBL_VER_INDEX);
  wire node_write = tbl_valid && (tbl_id == TBL_VER_NODE);
  wire qual_write = tbl_valid && (tbl_id == TBL_VER_QUAL);

  // Anchor lookup
  mw_ver_root #(
      .POS_W  (POS_W),
      .SEQ_W  (PKT_SEQ_W),
      .NODE_W (NODE_W),
      .INDEX_W(VX_W)
  ) u_root (
      .clk           (clk),
      .rst_n         (rst_n),
      .issue_valid   (root_valid),
      .issue_idx     (root_idx),
      .issue_ring    (root_ring),
      .issue_class   (root_class),
      .issue_seq     (root_seq),
      .pkt_epoch     (pkt_epoch),
      .ring_rd_en    (ring_rd_en[2]),
      .ring_rd_pos   (ring_rd_pos[2*POS_W+:POS_W]),
      .ring_window   (ring_window[2*264+:264]),
      .index_wr_en   (index_write),
      .index_wr_class(tbl_addr[16:15]),
      .index_wr_bank (tbl_bank),
      .index_wr_addr (tbl_addr[14:0]),
      .index_wr_data (tbl_data[VX_W-1:0]),
      .res_valid     (rres_valid),
      .res_idx       (rres_idx),
      .res_hit       (rres_hit),
      .res_node      (rres_node)
  );

  // Compare lanes
  genvar g;
  generate
    for (g = 0; g < 2; g = g + 1) begin : g_lane
      mw_ver_lane #(
          .POS_W (POS_W),
          .SEQ_W (PKT_SEQ_W),
          .NODE_W(NODE_W),
          .NODES (NODES),
          .QUALS (QUALS)
      ) u_lane (
          .clk           (clk),
          .rst_n         (rst_n),
          .issue_valid   (lane_valid[g]),
          .issue_idx     (lane_idx[6*g+:6]),
          .issue_node    (lane_node[NODE_W*g+:NODE_W]),
          .issue_pos     (lane_pos[11*g+:11]),
          .issue_ring    (lane_ring[POS_W*g+:POS_W]),
          .issue_seq     (lane_seq[PKT_SEQ_W*g+:PKT_SEQ_W]),
          .issue_pred    (lane_pred[8*g+:8]),
          .issue_root    (lane_root[g]),
          .issue_raw     (lane_raw[g]),
          .issue_resume  (lane_resume[g]),
          .issue_skip    (lane_skip[5*g+:5]),
          .issue_qmode   (lane_qmode[g]),
          .issue_qual    (lane_qual[14*g+:14]),
          .issue_qdepth  (lane_qdepth[11*g+:11]),
          .issue_qchecked(lane_qchecked[6*g+:6]),
          .issue_qdone   (lane_qdone[g]),
          .issue_qpass   (lane_qpass[g]),
          .pkt_ended     (pkt_ended),
          .pkt_end_ring  (pkt_end_ring),
          .commit_pos    (commit_pos),
          .hold          (lane_hold[g]),
          .head_idx      (queue_head_index),
          .ring_rd_en    (ring_rd_en[g]),
          .ring_rd_pos   (ring_rd_pos[POS_W*g+:POS_W]),
          .ring_window   (ring_window[264*g+:264]),
          .node_wr_en    (node_write),
          .node_wr_addr  (tbl_addr[NODE_W-1:0]),
          .node_wr_data  (tbl_data[VN_W-1:0]),
          .qual_wr_en    (qual_write),
          .qual_wr_addr  (tbl_addr[13:0]),
          .qual_wr_data  (tbl_data[VQ_W-1:0]),
          .event_busy    (lres_event_busy[g]),
          .out_valid     (lres_valid[g]),
          .out_idx       (lres_idx[6*g+:6]),
          .out_end       (lres_end[g]),
          .out_content   (lres_content[14*g+:14]),
          .out_depth     (lres_depth[11*g+:11]),
          .out_stay      (lres_stay[g]),
          .out_park      (lres_park[g]),
          .out_cont      (lres_cont[g]),
          .out_next      (lres_next[NODE_W*g+:NODE_W]),
          .out_raw       (lres_raw[g]),
          .out_cut       (lres_cut[g]),
          .out_done      (lres_done[5*g+:5]),
          .out_self_node (lres_self_node[NODE_W*g+:NODE_W]),
          .out_self_pos  (lres_self_pos[11*g+:11]),
          .out_self_pred (lres_self_pred[8*g+:8]),
          .out_self_root (lres_self_root[g]),
          .out_self_raw  (lres_self_raw[g]),
          .out_qualify   (lres_qualify[g]),
          .out_qual      (lres_qual[14*g+:14]),
          .out_qstep     (lres_qstep[g]),
          .out_qfound    (lres_qfound[g]),
          .out_qmore     (lres_qmore[g]),
          .out_qretry    (lres_qretry[g]),
          .out_qchecked  (lres_qchecked[6*g+:6]),
          .out_qneed     (lres_qneed[POS_W*g+:POS_W])
      );
    end
  endgenerate

  // Chains collected from the packet's retiring candidates, the first 4 kept
  reg [2:0] col_count;
  reg [CHAINS_W-1:0] col_chains;
  wire retire_carry = retire_valid && retire_cut && pkt_carry[retire_seq];
  assign retire_chain = retire_carry && (col_count < 3'd4);
  assign retire_ovf   = retire_carry && (col_count == 3'd4);
  wire [CX_CHAIN_W-1:0] retire_entry = {1'b0, retire_raw, retire_done, retire_node};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_count <= 3'd0;
      cw_valid  <= 1'b0;
    end else begin
      cw_valid <= marker_done;
      if (marker_done) begin
        col_count <= 3'd0;
      end else if (retire_chain) begin
        col_count <= col_count + 3'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (retire_chain) begin
      col_chains[CX_CHAIN_W*col_count[1:0]+:CX_CHAIN_W] <= retire_entry;
    end
    if (marker_done) begin
      cw_seq   <= retire_seq;
      cw_write <= pkt_carry[retire_seq] && pkt_good[retire_seq];
      cw_entry <= {col_chains, col_count};
    end
  end

  // Record stage ahead of the record FIFO
  reg rec_valid;
  reg rec_evict;
  reg [REC_W-1:0] rec_word;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid <= 1'b0;
    end else begin
      rec_valid <= ctl_fire;
    end
  end

  always @(posedge clk) begin
    if (ctl_fire) begin
      rec_evict <= is_evict;
      rec_word  <= {up_type, up_slot, up_flow, up_tag, up_data};
    end
  end

  reg [REC_W-1:0] rec_push_word;
  always @* begin
    rec_push_word = rec_word;
    if (rec_evict) begin
      rec_push_word[CX_CHAIN_CNT_LSB+:CHAIN_SLICE_W] = chain_read;
    end
  end

  wire unused_rec_ready;
  wire rec_head_valid;
  wire [REC_W-1:0] rec_head;
  wire rec_pop;
  wire [5:0] rec_fifo_count;

  mw_fifo_ram #(
      .WIDTH (REC_W),
      .DEPTH (REC_DEPTH),
      .ADDR_W(5),
      .CNT_W (6)
  ) u_records (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(rec_valid),
      .wr_ready(unused_rec_ready),
      .wr_data (rec_push_word),
      .rd_valid(rec_head_valid),
      .rd_ready(rec_pop),
      .rd_data (rec_head),
      .count   (rec_fifo_count)
  );

  // Output side packet state
  reg [PKT_SEQ_W-1:0] out_seq;
  reg out_open;
  reg [4:0] done_count;
  reg [4:0] pkt_count;

  wire [REC_TYPE_W-1:0] head_type = rec_head[REC_W-1-:REC_TYPE_W];
  wire head_is_start = (head_type == REC_START);
  wire head_is_end = (head_type == REC_END);
  // An END may leave in the cycle its marker retires. Markers retire in packet
  // order, so with no retired marker pending the one at the head is the END's.
  wire rec_go = rec_head_valid && (!head_is_end || (done_count != 5'd0) || marker_done);
  wire event_now = head_event && out_open && (head_seq == out_seq);
  wire event_with_start = head_event && rec_go && head_is_start && !out_open && (head_seq == (out_seq + 1'b1));

  reg [REC_W-1:0] out_record;
  always @* begin
    out_record = rec_head;
    if (head_is_end) begin
      out_record[EN_VER_CHAIN_OVF_LSB] = pkt_ovf[out_seq];
      out_record[EN_VER_CUT_LSB] = pkt_cut[out_seq];
    end
  end

  wire out_ready;
  wire out_valid = event_now || rec_go;
  wire out_send = out_valid && out_ready;
  wire out_ctl = !event_now;
  wire out_lane = event_now || event_with_start;
  wire [MT_W-1:0] out_event = {head_end_off, head_content};
  assign event_take = out_send && out_lane;
  assign rec_pop = out_send && out_ctl;
  wire start_sent = rec_pop && head_is_start;
  wire end_sent = rec_pop && head_is_end;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_seq    <= {PKT_SEQ_W{1'b1}};
      out_open   <= 1'b0;
      done_count <= 5'd0;
      pkt_count  <= 5'd0;
    end else begin
      if (start_sent) begin
        out_seq  <= out_seq + 1'b1;
        out_open <= 1'b1;
      end else if (end_sent) begin
        out_open <= 1'b0;
      end
      done_count <= done_count + {4'd0, marker_done} - {4'd0, end_sent};
      pkt_count  <= pkt_count + {4'd0, is_start} - {4'd0, end_sent};
    end
  end

  wire out_skid_valid;
  wire [OUT_W-1:0] out_skid_data;

  mw_skid #(
      .WIDTH(OUT_W)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_valid),
      .in_ready (out_ready),
      .in_data  ({out_ctl, out_record, out_lane, out_event}),
      .out_valid(out_skid_valid),
      .out_ready(dn_ready),
      .out_data (out_skid_data)
  );

  assign dn_valid = out_skid_valid;
  assign dn_ctl_valid = out_skid_data[OUT_W-1];
  assign {dn_type, dn_slot, dn_flow, dn_tag, dn_data} = out_skid_data[OUT_W-2-:REC_W];
  assign dn_lane_valid = out_skid_data[MT_W];
  assign dn_lane = out_skid_data[MT_W-1:0];

  // Input flow control: ring bytes still wanted, FIFOs and packets in flight
  // A packet not yet resumed holds the 32 bytes before its segment, where its
  // chains' windows start.
  wire rs_hold = pkt_live[rs_next] && !pkt_resumed[rs_next] && pkt_beat[rs_next];
  wire [POS_W-1:0] rs_hold_ring = pkt_seg_ring[POS_W*rs_next+:POS_W] - 13'd32;
  wire [POS_W-1:0] extract_used = extract_busy ? (wr_pos - extract_base) : {POS_W{1'b0}};
  wire [POS_W-1:0] hold_used = rs_hold ? (wr_pos - rs_hold_ring) : {POS_W{1'b0}};
  wire [POS_W-1:0] queue_used = wr_pos - queue_head_ring;
  wire [POS_W-1:0] slot_used = wr_pos - slot_ring;

  // An entry in the slice is the oldest while the queue is empty. The room is
  // taken from each source's own compare, so no pick of the oldest position
  // sits on the path to up_ready. The checker bounds ring_used.
  wire [POS_W-1:0] ring_used = queue_occupied ? queue_used : (slot_valid ? slot_used :
      ((hold_used > extract_used) ? hold_used : extract_used));
  wire unused_ring_used = ^ring_used;
  wire ring_room = queue_occupied ? (queue_used <= RING_SPAN) : (slot_valid ? (slot_used <= RING_SPAN) :
      ((hold_used <= RING_SPAN) && (extract_used <= RING_SPAN)));
  wire rec_room = (rec_fifo_count < REC_ROOM);
  wire pkt_room = (pkt_count < PKT_LIMIT);
  // An EVICT waits until the slot's packets have written their chains back,
  // and a FILL waits while the write port is taken by a write-back.
  wire up_record = up_valid && up_ctl_valid;
  wire evict_wait = up_record && (up_type == REC_EVICT) && (slot_busy != {SEQS{1'b0}});
  wire fill_wait = up_record && (up_type == REC_FILL) && cw_valid;
  assign up_ready = running && ring_room && rec_room && pkt_room && hit_ready && !evict_wait && !fill_wait;

  // Events
  reg [6:0] evt_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_q <= 7'd0;
    end else begin
      evt_q <= {
        rs_step && rs_drop,
        rs_alloc && queue_ready,
        retire_chain,
        retire_valid && retire_cut && !pkt_carry[retire_seq],
        retire_ovf,
        retire_valid && retire_false,
        event_take
      };
    end
  end
  assign evt = evt_q;

endmodule
