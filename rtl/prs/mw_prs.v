// Parser: ingress FIFO, frame mux, cell reservation, frame write and records
//
// MAC frames wait in the ingress FIFO and are muxed with re-injected frames at
// frame boundaries. A frame reserves its cells from the IP length in its first
// beat, is written to mw_pbf beat by beat, and its first 256 bytes go through the
// parse pipeline, which makes the START record. The END record is made at the
// last beat, and the output sends START and END records strictly alternately.
module mw_prs (
    clk,
    rst_n,
    s_axis_tdata,
    s_axis_tkeep,
    s_axis_tlast,
    s_axis_tuser,
    s_axis_tvalid,
    s_axis_tready,
    rij_valid,
    rij_ready,
    rij_data,
    rij_keep,
    rij_last,
    rij_lost,
    rij_kept,
    rij_epoch,
    rsv_valid,
    rsv_ready,
    rsv_cells,
    rsv_reinj,
    rsv_handle,
    wr_valid,
    wr_ready,
    wr_data,
    wr_last,
    wr_bytes,
    park_credit,
    pbf_mac_room,
    dn_valid,
    dn_ready,
    dn_type,
    dn_slot,
    dn_flow,
    dn_tag,
    dn_data,
    init_done,
    epoch,
    stamp,
    evt
);
  parameter integer FIFO_BYTES = 16384;
  parameter integer PARK_ENTRIES = 256;
  parameter integer START_DEPTH = 8;
  parameter integer END_DEPTH = 8;

  `include "mw_stream.vh"
  `include "mw_csr_map.vh"

  localparam integer FIFO_DEPTH = FIFO_BYTES / 64;
  localparam integer FIFO_ADDR_W = $clog2(FIFO_DEPTH);
  localparam integer FIFO_CNT_W = FIFO_ADDR_W + 1;
  localparam integer FIFO_W = 512 + 7 + 1 + 1;
  localparam integer MAC_FIRST_LEVEL = FIFO_DEPTH / 2;
  localparam [FIFO_CNT_W-1:0] MAC_FIRST_COUNT = MAC_FIRST_LEVEL[FIFO_CNT_W-1:0];
  localparam integer MAC_FULL_LEVEL = FIFO_DEPTH - FIFO_DEPTH / 16;
  localparam [FIFO_CNT_W-1:0] MAC_FULL_COUNT = MAC_FULL_LEVEL[FIFO_CNT_W-1:0];
  localparam integer QUEUE_CNT_W = 5;
  localparam [QUEUE_CNT_W-1:0] START_LIMIT = START_DEPTH[QUEUE_CNT_W-1:0];
  localparam [QUEUE_CNT_W-1:0] QUEUE_ONE = 5'd1;
  localparam integer PARK_W = 10;
  localparam [PARK_W-1:0] PARK_CREDITS = PARK_ENTRIES[PARK_W-1:0];
  localparam [PARK_W-1:0] PARK_ONE = 10'd1;
  localparam integer IP_END_W = 17;
  localparam integer BEAT_INDEX_W = 8;
  localparam integer FRAME_LEN_W = 15;
  localparam integer META_W = 1 + ST_FRAME_LEN_W + EPOCH_W + 1 + CELLS_W + HANDLE_W;
  localparam integer START_W = ST_TCP_FLAGS_LSB + 8;
  localparam integer END_W = EN_FRAME_LEN_LSB + EN_FRAME_LEN_W;
  localparam [BEAT_INDEX_W-1:0] BEATS_STORED = 8'd144;
  localparam [BEAT_INDEX_W-1:0] BEAT_LAST_STORED = 8'd143;
  localparam [BEAT_INDEX_W-1:0] BEAT_HEADER_LAST = 8'd3;
  localparam [BEAT_INDEX_W-1:0] BEAT_INDEX_MAX = 8'd255;
  localparam [BEAT_INDEX_W-1:0] BEAT_ONE = 8'd1;
  localparam [FRAME_LEN_W-1:0] FRAME_LEN_MAX = 15'h7FFF;
  localparam [FRAME_LEN_W-1:0] FRAME_BYTES_MAX = 15'd9216;
  localparam [FRAME_LEN_W-1:0] FRAME_BYTES_MIN = 15'd60;
  localparam [FRAME_LEN_W-1:0] HEADER_BYTES = 15'd256;
  localparam [ST_FRAME_LEN_W-1:0] ST_FRAME_LEN_MAX = 16'hFFFF;
  localparam [EN_FRAME_LEN_W-1:0] EN_FRAME_LEN_MAX = 14'h3FFF;
  localparam [CELLS_W-1:0] CELLS_ONE = 6'd1;

  input wire clk;
  input wire rst_n;

  // MAC frames
  input wire [511:0] s_axis_tdata;
  input wire [63:0] s_axis_tkeep;
  input wire s_axis_tlast;
  input wire s_axis_tuser;
  input wire s_axis_tvalid;
  output wire s_axis_tready;

  // Re-injected frames from mw_tro
  input wire rij_valid;
  output wire rij_ready;
  input wire [511:0] rij_data;
  input wire [63:0] rij_keep;
  input wire rij_last;
  input wire rij_lost;
  input wire rij_kept;
  input wire [EPOCH_W-1:0] rij_epoch;

  // Packet buffer reservation and write
  output wire rsv_valid;
  input wire rsv_ready;
  output wire [CELLS_W-1:0] rsv_cells;
  output wire rsv_reinj;
  input wire [HANDLE_W-1:0] rsv_handle;
  output wire wr_valid;
  input wire wr_ready;
  output wire [511:0] wr_data;
  output wire wr_last;
  output wire [6:0] wr_bytes;

  // Park credit returned by mw_flw
  input wire park_credit;
  input wire pbf_mac_room;

  // Records to mw_hcl
  output wire dn_valid;
  input wire dn_ready;
  output wire [REC_TYPE_W-1:0] dn_type;
  output wire [REC_SLOT_W-1:0] dn_slot;
  output wire [REC_FLOW_W-1:0] dn_flow;
  output wire [REC_TAG_W-1:0] dn_tag;
  output wire [REC_DATA_W-1:0] dn_data;

  input wire init_done;
  input wire [EPOCH_W-1:0] epoch;
  output reg stamp;
  output reg [7:0] evt;

  // Valid bytes of a beat, contiguous from byte 0
  function [6:0] keep_bytes;
    input [63:0] keep;
    integer i;
    begin
      keep_bytes = 7'd0;
      for (i = 0; i < 64; i = i + 1) begin
        if (keep[i]) begin
          keep_bytes = i[6:0] + 7'd1;
        end
      end
    end
  endfunction

  // Not ready in the first cycle after reset
  reg prs_running;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prs_running <= 1'b0;
    end else begin
      prs_running <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Ingress FIFO
  // ---------------------------------------------------------------------------

  wire fifo_wr_ready;
  wire fifo_rd_valid;
  wire fifo_rd_ready;
  wire [FIFO_W-1:0] fifo_rd_data;
  wire [FIFO_CNT_W-1:0] fifo_count;

  assign s_axis_tready = init_done && fifo_wr_ready;

  mw_fifo_ram #(
      .WIDTH (FIFO_W),
      .DEPTH (FIFO_DEPTH),
      .ADDR_W(FIFO_ADDR_W),
      .CNT_W (FIFO_CNT_W)
  ) u_ingress (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(s_axis_tvalid && init_done),
      .wr_ready(fifo_wr_ready),
      .wr_data ({s_axis_tuser, s_axis_tlast, keep_bytes(s_axis_tkeep), s_axis_tdata}),
      .rd_valid(fifo_rd_valid),
      .rd_ready(fifo_rd_ready),
      .rd_data (fifo_rd_data),
      .count   (fifo_count)
  );

  // ---------------------------------------------------------------------------
  // Frame mux
  // ---------------------------------------------------------------------------

  // Re-injected beats and the returned park credit go through registers first, so
  // the mux select, which fans out to every data bit, starts at flops only.
  localparam integer RIJ_W = 512 + 7 + 1 + 1 + 1 + EPOCH_W;

  wire rij_open = prs_running && init_done;
  wire rij_slice_ready;
  wire rij_beat_valid;
  wire rij_beat_ready;
  wire [RIJ_W-1:0] rij_beat;
  reg park_credit_q;

  assign rij_ready = rij_slice_ready && rij_open;

  mw_skid #(
      .WIDTH(RIJ_W)
  ) u_reinj_in (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rij_valid && rij_open),
      .in_ready (rij_slice_ready),
      .in_data  ({rij_epoch, rij_lost, rij_kept, rij_last, keep_bytes(rij_keep), rij_data}),
      .out_valid(rij_beat_valid),
      .out_ready(rij_beat_ready),
      .out_data (rij_beat)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_credit_q <= 1'b0;
    end else begin
      park_credit_q <= park_credit;
    end
  end

  // A MAC frame needs a park credit. Re-injected frames go first unless the
  // FIFO is half full, so MAC frames never wait long enough to fill it. A FIFO that
  // is nearly full can only mean a slow output, since a re-injected frame taken
  // below half adds at most about 101 beats, so there the two sources alternate and
  // drains are not starved by backpressure.
  reg mux_busy;
  reg mux_reinj;
  reg [PARK_W-1:0] park_credits;
  reg park_credits_loaded;
  wire s1_ready;

  wire mac_credit = (park_credits != {PARK_W{1'b0}});
  wire mac_offer = fifo_rd_valid && mac_credit && pbf_mac_room;
  wire mac_yield = (fifo_count >= MAC_FULL_COUNT) && !mux_reinj;
  wire pick_mac = mac_offer && (((fifo_count >= MAC_FIRST_COUNT) && !mac_yield) || !rij_beat_valid);
  wire pick_rij = rij_beat_valid && !pick_mac;

  wire mux_select_reinj = mux_busy ? mux_reinj : pick_rij;
  wire mux_valid = mux_busy ? (mux_reinj ? rij_beat_valid : fifo_rd_valid) : (pick_mac || pick_rij);
  wire mux_fire = mux_valid && s1_ready;
  wire [511:0] mux_data = mux_select_reinj ? rij_beat[511:0] : fifo_rd_data[511:0];
  wire [6:0] mux_bytes = mux_select_reinj ? rij_beat[518:512] : fifo_rd_data[518:512];
  wire mux_last = mux_select_reinj ? rij_beat[519] : fifo_rd_data[519];
  wire mux_user = mux_select_reinj ? rij_beat[521] : fifo_rd_data[520];
  wire mac_admit = mux_fire && !mux_busy && !mux_select_reinj;

  assign fifo_rd_ready  = s1_ready && (mux_busy ? !mux_reinj : pick_mac);
  assign rij_beat_ready = s1_ready && (mux_busy ? mux_reinj : pick_rij);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mux_busy  <= 1'b0;
      mux_reinj <= 1'b0;
    end else if (mux_fire) begin
      mux_busy  <= !mux_last;
      mux_reinj <= mux_select_reinj;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: beat from the mux
  // ---------------------------------------------------------------------------

  // A skid slice, so the ready chain of the later stages stops here and does
  // not reach the FIFO read logic. The user bit is the MAC's error flag, or
  // rij_lost for a re-injected frame. The kept bits come straight from the
  // re-injection slice and count only with the re-injection bit, so the mux
  // select drives no more loads.
  localparam integer S1_W = 512 + 7 + 4 + 1 + EPOCH_W;

  wire s1_valid;
  wire [S1_W-1:0] s1_word;
  wire s2_ready;

  wire [S1_W-1:0] s1_in_word = {
    rij_beat[RIJ_W-1-:EPOCH_W],
    rij_beat[520],
    !mux_busy,
    mux_select_reinj,
    mux_user,
    mux_last,
    mux_bytes,
    mux_data
  };

  mw_skid #(
      .WIDTH(S1_W)
  ) u_stage1 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mux_valid),
      .in_ready (s1_ready),
      .in_data  (s1_in_word),
      .out_valid(s1_valid),
      .out_ready(s2_ready),
      .out_data (s1_word)
  );

  wire [511:0] s1_data = s1_word[511:0];
  wire [6:0] s1_bytes = s1_word[518:512];
  wire s1_last = s1_word[519];
  wire s1_user = s1_word[520];
  wire s1_reinj = s1_word[521];
  wire s1_first = s1_word[522];
  wire s1_kept = s1_word[523];
  wire [EPOCH_W-1:0] s1_kept_epoch = s1_word[S1_W-1-:EPOCH_W];

  wire [1:0] first_eth_kind;
  wire [1:0] first_l3_sel;
  wire first_ip_valid;
  wire [IP_END_W-1:0] first_ip_end;
  wire [CELLS_W-1:0] first_cells;

  mw_prs_first u_first (
      .data    (s1_data),
      .bytes   (s1_bytes),
      .last    (s1_last),
      .eth_kind(first_eth_kind),
      .l3_sel  (first_l3_sel),
      .ip_valid(first_ip_valid),
      .ip_end  (first_ip_end),
      .cells   (first_cells)
  );

  // ---------------------------------------------------------------------------
  // Stage 2: reservation
  // ---------------------------------------------------------------------------

  reg s2_valid;
  reg [511:0] s2_data;
  reg [6:0] s2_bytes;
  reg s2_last;
  reg s2_user;
  reg s2_reinj;
  reg s2_first;
  reg [1:0] s2_eth_kind;
  reg [1:0] s2_l3_sel;
  reg s2_ip_valid;
  reg [IP_END_W-1:0] s2_ip_end;
  reg [CELLS_W-1:0] s2_cells;
  reg s2_rsv_done;
  reg [HANDLE_W-1:0] s2_handle;
  wire s3_ready;

  assign rsv_valid = s2_valid && s2_first && !s2_rsv_done;
  assign rsv_cells = s2_cells;
  assign rsv_reinj = s2_reinj;

  wire rsv_fire = rsv_valid && rsv_ready;
  wire s2_go = s2_valid && (!s2_first || s2_rsv_done || rsv_ready) && s3_ready;
  wire [HANDLE_W-1:0] s2_handle_now = s2_rsv_done ? s2_handle : rsv_handle;

  assign s2_ready = !s2_valid || s2_go;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid    <= 1'b0;
      s2_rsv_done <= 1'b0;
    end else if (s2_ready) begin
      s2_valid    <= s1_valid;
      s2_rsv_done <= 1'b0;
    end else if (rsv_fire) begin
      s2_rsv_done <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (s2_ready && s1_valid) begin
      s2_data     <= s1_data;
      s2_bytes    <= s1_bytes;
      s2_last     <= s1_last;
      s2_user     <= s1_user;
      s2_reinj    <= s1_reinj;
      s2_first    <= s1_first;
      s2_eth_kind <= first_eth_kind;
      s2_l3_sel   <= first_l3_sel;
      s2_ip_valid <= first_ip_valid;
      s2_ip_end   <= first_ip_end;
      s2_cells    <= first_cells;
    end
    if (rsv_fire) begin
      s2_handle <= rsv_handle;
    end
  end

  // Kept epoch of a re-injected frame
  reg s2_kept;
  reg [EPOCH_W-1:0] s2_kept_epoch;

  always @(posedge clk) begin
    if (s2_ready && s1_valid) begin
      s2_kept <= s1_reinj && s1_kept;
      s2_kept_epoch <= s1_kept_epoch;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: frame write, header capture, END
  // ---------------------------------------------------------------------------

  reg s3_valid;
  reg [511:0] s3_data;
  reg [6:0] s3_bytes;
  reg s3_last;
  reg s3_user;
  reg s3_first;
  reg [HANDLE_W-1:0] s3_handle;
  reg [CELLS_W-1:0] s3_cells;
  reg s3_reinj;
  reg [EPOCH_W-1:0] s3_epoch;
  reg [1:0] s3_eth_kind;
  reg [1:0] s3_l3_sel;
  reg s3_ip_valid;
  reg [IP_END_W-1:0] s3_ip_end;

  // Progress of the frame in stage 3
  reg [BEAT_INDEX_W-1:0] frame_beats;
  reg [FRAME_LEN_W-1:0] frame_bytes;
  reg [QUEUE_CNT_W-1:0] start_used;
  wire end_wr_ready;

  wire [BEAT_INDEX_W-1:0] s3_index = s3_first ? {BEAT_INDEX_W{1'b0}} : frame_beats;
  wire [FRAME_LEN_W-1:0] s3_before = s3_first ? {FRAME_LEN_W{1'b0}} : frame_bytes;
  wire [FRAME_LEN_W:0] s3_sum = {1'b0, s3_before} + {9'd0, s3_bytes};
  wire [FRAME_LEN_W-1:0] s3_length = s3_sum[FRAME_LEN_W] ? FRAME_LEN_MAX : s3_sum[FRAME_LEN_W-1:0];
  wire s3_store = (s3_index < BEATS_STORED);
  wire s3_header_done = (s3_index <= BEAT_HEADER_LAST) && (s3_last || (s3_index == BEAT_HEADER_LAST));
  wire start_room = (start_used < START_LIMIT);
  wire s3_go = s3_valid && (!s3_header_done || start_room) && (!s3_last || end_wr_ready);
  wire s3_fire = s3_go && (!s3_store || wr_ready);

  assign s3_ready = !s3_valid || s3_fire;

  // Bytes past 9,216 are not stored, so the 144th beat closes the buffer frame
  assign wr_valid = s3_go && s3_store;
  assign wr_data  = s3_data;
  assign wr_last  = s3_last || (s3_index == BEAT_LAST_STORED);
  assign wr_bytes = s3_bytes;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
    end else if (s3_ready) begin
      s3_valid <= s2_go;
    end
  end

  always @(posedge clk) begin
    if (s2_go) begin
      s3_data  <= s2_data;
      s3_bytes <= s2_bytes;
      s3_last  <= s2_last;
      s3_user  <= s2_user;
      s3_first <= s2_first;
    end
    if (s2_go && s2_first) begin
      s3_handle   <= s2_handle_now;
      s3_cells    <= s2_cells;
      s3_reinj    <= s2_reinj;
      s3_epoch    <= s2_kept ? s2_kept_epoch : epoch;
      s3_eth_kind <= s2_eth_kind;
      s3_l3_sel   <= s2_l3_sel;
      s3_ip_valid <= s2_ip_valid;
      s3_ip_end   <= s2_ip_end;
    end
  end

  // Epoch stamp at the first beat. A frame with the kept bit takes its stamp
  // from mw_tro, which also counts it in flight, so it raises no stamp here.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp <= 1'b0;
    end else begin
      stamp <= s2_go && s2_first && !s2_kept;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_beats <= {BEAT_INDEX_W{1'b0}};
      frame_bytes <= {FRAME_LEN_W{1'b0}};
    end else if (s3_fire) begin
      frame_beats <= s3_last ? {BEAT_INDEX_W{1'b0}} :
          ((s3_index == BEAT_INDEX_MAX) ? BEAT_INDEX_MAX : s3_index + BEAT_ONE);
      frame_bytes <= s3_last ? {FRAME_LEN_W{1'b0}} : s3_length;
    end
  end

  // Header capture, one 64-byte word per beat
  reg [511:0] header_beat0;
  reg [511:0] header_beat1;
  reg [511:0] header_beat2;
  reg [511:0] header_beat3;
  reg capture_valid;
  reg [8:0] capture_length;
  reg [1:0] capture_eth_kind;
  reg [1:0] capture_l3_sel;
  reg capture_ip_valid;
  reg [IP_END_W-1:0] capture_ip_end;
  reg [META_W-1:0] capture_meta;

  wire [ST_FRAME_LEN_W-1:0] s3_expected_length = !s3_ip_valid ? {ST_FRAME_LEN_W{1'b0}} :
      (s3_ip_end[IP_END_W-1] ? ST_FRAME_LEN_MAX : s3_ip_end[ST_FRAME_LEN_W-1:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_valid <= 1'b0;
    end else begin
      capture_valid <= s3_fire && s3_header_done;
    end
  end

  always @(posedge clk) begin
    if (s3_fire && (s3_index <= BEAT_HEADER_LAST)) begin
      case (s3_index[1:0])
        2'd0: header_beat0 <= s3_data;
        2'd1: header_beat1 <= s3_data;
        2'd2: header_beat2 <= s3_data;
        default: header_beat3 <= s3_data;
      endcase
    end
    if (s3_fire && s3_header_done) begin
      capture_length <= (s3_length > HEADER_BYTES) ? 9'd256 : s3_length[8:0];
      capture_eth_kind <= s3_eth_kind;
      capture_l3_sel <= s3_l3_sel;
      capture_ip_valid <= s3_ip_valid;
      capture_ip_end <= s3_ip_end;
      capture_meta <= {s3_ip_valid, s3_expected_length, s3_epoch, s3_reinj, s3_cells, s3_handle};
    end
  end

  // Frame status at the last beat, first that applies
  wire s3_oversize = (s3_length > FRAME_BYTES_MAX);
  wire s3_runt = (s3_length < FRAME_BYTES_MIN);
  wire s3_trunc = s3_ip_valid && (s3_ip_end > {2'd0, s3_length});
  reg [EN_STATUS_W-1:0] s3_status;

  always @* begin
    if (s3_user) begin
      s3_status = s3_reinj ? FSTAT_LOST : FSTAT_MAC_ERR;
    end else if (s3_oversize) begin
      s3_status = FSTAT_OVERSIZE;
    end else if (s3_runt) begin
      s3_status = FSTAT_RUNT;
    end else if (s3_trunc) begin
      s3_status = FSTAT_TRUNC;
    end else begin
      s3_status = FSTAT_GOOD;
    end
  end

  // Bits 1:0 give the beat within the cell
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BEAT_INDEX_W-1:0] s3_stored_last = s3_store ? s3_index : BEAT_LAST_STORED;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CELLS_W-1:0] s3_cells_used = s3_stored_last[CELLS_W+1:2] + CELLS_ONE;
  wire [EN_FRAME_LEN_W-1:0] s3_end_length = s3_length[FRAME_LEN_W-1] ? EN_FRAME_LEN_MAX :
      s3_length[EN_FRAME_LEN_W-1:0];
  wire end_push = s3_fire && s3_last;

  // ---------------------------------------------------------------------------
  // Parse pipeline and record queues
  // ---------------------------------------------------------------------------

  wire parse_valid;
  wire [ST_PSTAT_W-1:0] parse_pstat;
  wire parse_flowpkt;
  wire [KEY_W-1:0] parse_key;
  wire [HASH_W-1:0] parse_hash1;
  wire [HASH_W-1:0] parse_hash2;
  wire [ST_PAY_OFF_W-1:0] parse_pay_off;
  wire [ST_PAY_LEN_W-1:0] parse_pay_len;
  wire [SEQ_W-1:0] parse_tcp_seq;
  wire [7:0] parse_tcp_flags;
  wire [META_W-1:0] parse_meta;

  mw_prs_parse #(
      .META_W(META_W)
  ) u_parse (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (capture_valid),
      .in_header    ({header_beat3, header_beat2, header_beat1, header_beat0}),
      .in_length    (capture_length),
      .in_eth_kind  (capture_eth_kind),
      .in_l3_sel    (capture_l3_sel),
      .in_ip_valid  (capture_ip_valid),
      .in_ip_end    (capture_ip_end),
      .in_meta      (capture_meta),
      .out_valid    (parse_valid),
      .out_pstat    (parse_pstat),
      .out_flowpkt  (parse_flowpkt),
      .out_key      (parse_key),
      .out_hash1    (parse_hash1),
      .out_hash2    (parse_hash2),
      .out_pay_off  (parse_pay_off),
      .out_pay_len  (parse_pay_len),
      .out_tcp_seq  (parse_tcp_seq),
      .out_tcp_flags(parse_tcp_flags),
      .out_meta     (parse_meta)
  );

  wire parse_ip_valid = parse_meta[META_W-1];
  wire [ST_FRAME_LEN_W-1:0] parse_frame_len = parse_meta[META_W-2-:ST_FRAME_LEN_W];
  wire [EPOCH_W-1:0] parse_epoch = parse_meta[HANDLE_W+CELLS_W+1+:EPOCH_W];
  wire parse_reinj = parse_meta[HANDLE_W+CELLS_W];
  wire [CELLS_W-1:0] parse_cells = parse_meta[HANDLE_W+:CELLS_W];
  wire [HANDLE_W-1:0] parse_handle = parse_meta[0+:HANDLE_W];

  // START fields, in record order. Bit 31 tells a frame whose fixed IP header was
  // read from one without, which the parse status alone cannot.
  wire [START_W-1:0] start_entry = {
    parse_tcp_flags,
    parse_tcp_seq,
    parse_hash2,
    parse_hash1,
    {(ST_HASH1_LSB - ST_PAY_LEN_LSB - ST_PAY_LEN_W) {1'b0}},
    parse_pay_len,
    parse_pay_off,
    parse_frame_len,
    {(ST_FRAME_LEN_LSB - ST_KEY_LSB - KEY_W) {1'b0}},
    parse_key,
    parse_ip_valid,
    parse_flowpkt,
    parse_pstat,
    parse_epoch,
    parse_reinj,
    parse_cells,
    parse_handle
  };

  wire [END_W-1:0] end_entry = {s3_end_length, s3_status, s3_cells_used, s3_handle};

  wire start_rd_valid;
  wire start_rd_ready;
  wire [START_W-1:0] start_rd_data;
  wire end_rd_valid;
  wire end_rd_ready;
  wire [END_W-1:0] end_rd_data;

  // The START queue has room by the start_used credit, so its ready and the
  // counts are read only by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire start_wr_ready;
  wire [3:0] start_count;
  wire [3:0] end_count;
  /* verilator lint_on UNUSEDSIGNAL */

  mw_fifo #(
      .WIDTH(START_W),
      .DEPTH(START_DEPTH),
      .CNT_W(4)
  ) u_start_queue (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(parse_valid),
      .wr_ready(start_wr_ready),
      .wr_data (start_entry),
      .rd_valid(start_rd_valid),
      .rd_ready(start_rd_ready),
      .rd_data (start_rd_data),
      .count   (start_count)
  );

  mw_fifo #(
      .WIDTH(END_W),
      .DEPTH(END_DEPTH),
      .CNT_W(4)
  ) u_end_queue (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(end_push),
      .wr_ready(end_wr_ready),
      .wr_data (end_entry),
      .rd_valid(end_rd_valid),
      .rd_ready(end_rd_ready),
      .rd_data (end_rd_data),
      .count   (end_count)
  );

  // ---------------------------------------------------------------------------
  // Record output, START and END alternately
  // ---------------------------------------------------------------------------

  reg expect_end;

  assign dn_valid = expect_end ? end_rd_valid : start_rd_valid;
  assign dn_type = expect_end ? REC_END : REC_START;
  assign dn_slot = {REC_SLOT_W{1'b0}};
  assign dn_flow = {REC_FLOW_W{1'b0}};
  assign dn_tag = {REC_TAG_W{1'b0}};
  assign dn_data = expect_end ? {{(REC_DATA_W - END_W) {1'b0}}, end_rd_data} :
      {{(REC_DATA_W - START_W) {1'b0}}, start_rd_data};

  wire dn_fire = dn_valid && dn_ready;
  wire start_leave = dn_fire && !expect_end;

  assign start_rd_ready = dn_ready && !expect_end;
  assign end_rd_ready   = dn_ready && expect_end;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_end <= 1'b0;
    end else if (dn_fire) begin
      expect_end <= !expect_end;
    end
  end

  // START entries in the pipeline or the queue
  wire start_take = s3_fire && s3_header_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_used <= {QUEUE_CNT_W{1'b0}};
    end else if (start_take && !start_leave) begin
      start_used <= start_used + QUEUE_ONE;
    end else if (start_leave && !start_take) begin
      start_used <= start_used - QUEUE_ONE;
    end
  end

  // Park credits: one per park entry once mw_flw is up, one taken per MAC frame
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_credits <= {PARK_W{1'b0}};
      park_credits_loaded <= 1'b0;
    end else if (!park_credits_loaded) begin
      if (init_done) begin
        park_credits <= PARK_CREDITS;
        park_credits_loaded <= 1'b1;
      end
    end else if (mac_admit && !park_credit_q) begin
      park_credits <= park_credits - PARK_ONE;
    end else if (park_credit_q && !mac_admit) begin
      park_credits <= park_credits + PARK_ONE;
    end
  end

  // ---------------------------------------------------------------------------
  // Events, MAC frames only
  // ---------------------------------------------------------------------------

  wire end_mac = end_push && !s3_reinj;
  wire parse_mac = parse_valid && !parse_reinj;
  reg [7:0] evt_next;

  always @* begin
    evt_next = 8'd0;
    evt_next[EVT_PRS_FRAME] = end_mac;
    evt_next[EVT_PRS_MAC_ERR] = end_mac && (s3_status == FSTAT_MAC_ERR);
    evt_next[EVT_PRS_TRUNC] = end_mac && (s3_status == FSTAT_TRUNC);
    evt_next[EVT_PRS_OVERSIZE] = end_mac && (s3_status == FSTAT_OVERSIZE);
    evt_next[EVT_PRS_RUNT] = end_mac && (s3_status == FSTAT_RUNT);
    evt_next[EVT_PRS_PARSE_ERR] = parse_mac && (parse_pstat == PSTAT_PARSE_ERR);
    evt_next[EVT_PRS_HDR_LONG] = parse_mac && (parse_pstat == PSTAT_HDR_LONG);
    evt_next[EVT_PRS_NONFLOW] = parse_mac && (parse_pstat == PSTAT_NONFLOW);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt <= 8'd0;
    end else begin
      evt <= evt_next;
    end
  end

endmodule
