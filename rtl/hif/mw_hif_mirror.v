// Mirror copies: frames from the packet buffer into buffers posted on the
// mirror descriptor ring, several copies in flight
//
// Requests queue in order and take the next posted descriptor, or are marked
// dropped when software has posted none. The reader pops each copy's
// descriptor from the store filled by mw_hif_fetch and reads the frame's cells
// at most two cells ahead of the writer, which sends each cell as one burst and
// then the completion over the descriptor slot. mir_done goes out once the
// last cell needed is read, so mw_vdt can free the frame while the writes
// finish and the reader moves on to the next copy.
module mw_hif_mirror (
    clk,
    rst_n,
    mir_valid,
    mir_ready,
    mir_handle,
    mir_len,
    mir_done,
    pbf_req_valid,
    pbf_req_ready,
    pbf_req_cell,
    pbf_rsp_valid,
    pbf_rsp_data,
    pbf_rsp_next,
    desc_valid,
    desc_ready,
    desc_data,
    burst_valid,
    burst_ready,
    burst_addr,
    burst_len,
    burst_completion,
    w_valid,
    w_ready,
    w_data,
    w_strb,
    w_last,
    mirror_base,
    mirror_size_log2,
    mirror_post,
    mirror_taken,
    evt_drop,
    evt_desc_err,
    evt_trunc
);

  `include "mw_stream.vh"
  `include "mw_mem_if.vh"

  localparam integer QUEUE_DEPTH = 4;
  localparam integer QUEUE_CNT_W = 3;

  // Reader states
  localparam [0:0] R_IDLE = 1'b0;
  localparam [0:0] R_CELLS = 1'b1;

  // Writer states
  localparam integer WSTATE_W = 2;
  localparam [WSTATE_W-1:0] W_DATA = 2'd0;
  localparam [WSTATE_W-1:0] W_COMPLETION = 2'd1;
  localparam [WSTATE_W-1:0] W_COMPLETION_W = 2'd2;

  localparam [4:0] SIZE_LOG2_MAX = 5'd15;
  localparam integer SLOT_W = 15;
  localparam integer DESC_LSB = 5;
  localparam integer LINE_W = HOST_ADDR_W - DESC_LSB;
  localparam integer CELL_LSB = 8;
  localparam integer BASE_W = HOST_ADDR_W - CELL_LSB;
  localparam integer DESC_W = 1 + 16 + BASE_W;
  localparam integer CELL_BEATS = PBF_CELL_W / HOST_DATA_W;
  localparam integer BEAT_BYTES = HOST_DATA_W / 8;
  localparam integer BYTES_W = 16;
  localparam integer CELL_INDEX_W = BYTES_W - CELL_LSB;
  localparam [BYTES_W-1:0] CELL_BYTES = 16'd256;

  // Completion flags
  localparam integer FLAG_W = 3;
  localparam integer FLAG_DONE = 0;
  localparam integer FLAG_TRUNC = 1;
  localparam integer FLAG_DESC_ERR = 2;

  // Request queue entry: dropped flag, handle, length
  localparam integer REQ_W = 1 + HANDLE_W + LEN_W;

  // Write queue entry: slot line, buffer base and size, bytes to copy, frame length, flags
  localparam integer JOB_W = LINE_W + BASE_W + 16 + BYTES_W + LEN_W + FLAG_W;

  input wire clk;
  input wire rst_n;

  // Requests from mw_vdt
  input wire mir_valid;
  output wire mir_ready;
  input wire [HANDLE_W-1:0] mir_handle;
  input wire [LEN_W-1:0] mir_len;
  output reg mir_done;

  // Cell reads
  output wire pbf_req_valid;
  input wire pbf_req_ready;
  output wire [HANDLE_W-1:0] pbf_req_cell;
  input wire pbf_rsp_valid;
  input wire [PBF_CELL_W-1:0] pbf_rsp_data;
  input wire [HANDLE_W-1:0] pbf_rsp_next;

  // Descriptor store
  input wire desc_valid;
  output wire desc_ready;
  input wire [DESC_W-1:0] desc_data;

  // Write bursts through the shared write channel
  output wire burst_valid;
  input wire burst_ready;
  output wire [HOST_ADDR_W-1:0] burst_addr;
  output wire [7:0] burst_len;
  output wire burst_completion;
  output wire w_valid;
  input wire w_ready;
  output wire [HOST_DATA_W-1:0] w_data;
  output wire [HOST_DATA_W/8-1:0] w_strb;
  output wire w_last;

  // Ring
  input wire [63:0] mirror_base;
  input wire [4:0] mirror_size_log2;
  input wire [15:0] mirror_post;
  output wire [15:0] mirror_taken;

  output reg evt_drop;
  output reg evt_desc_err;
  output reg evt_trunc;

  // ---------------------------------------------------------------------------
  // Request queue and the drop decision

  reg [15:0] mir_taken;

  wire [4:0] mir_size_log2 = (mirror_size_log2 > SIZE_LOG2_MAX) ? SIZE_LOG2_MAX : mirror_size_log2;
  wire [16:0] mir_size = 17'd1 << mir_size_log2;
  wire [15:0] mir_slot_mask = mir_size[15:0] - 16'd1;

  // A count past the ring size means software moved MIRROR_POST back
  wire [15:0] mir_pending = mirror_post - mir_taken;
  wire mir_posted = (mir_pending != 16'd0) && ({1'b0, mir_pending} <= mir_size);

  wire mir_take = mir_valid && mir_ready;
  wire mir_head_valid;
  wire mir_head_pop;
  wire [REQ_W-1:0] mir_head;
  wire [QUEUE_CNT_W-1:0] mir_queue_count;

  mw_fifo #(
      .WIDTH(REQ_W),
      .DEPTH(QUEUE_DEPTH),
      .CNT_W(QUEUE_CNT_W)
  ) u_request (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(mir_valid),
      .wr_ready(mir_ready),
      .wr_data ({!mir_posted, mir_handle, mir_len}),
      .rd_valid(mir_head_valid),
      .rd_ready(mir_head_pop),
      .rd_data (mir_head),
      .count   (mir_queue_count)
  );

  assign mirror_taken = mir_taken;

  wire mir_head_dropped = mir_head[REQ_W-1];
  wire [HANDLE_W-1:0] mir_head_handle = mir_head[LEN_W+:HANDLE_W];
  wire [LEN_W-1:0] mir_head_len = mir_head[LEN_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mir_taken <= 16'd0;
      evt_drop  <= 1'b0;
    end else begin
      if (mir_take && mir_posted) mir_taken <= mir_taken + 16'd1;
      evt_drop <= mir_take && !mir_posted;
    end
  end

  // ---------------------------------------------------------------------------
  // Reader: the descriptor, the copy's fields, then the cells

  reg mir_rd_state;
  reg [SLOT_W-1:0] mir_rd_slot;
  reg [CELL_INDEX_W-1:0] mir_rd_cells_needed;
  reg [CELL_INDEX_W-1:0] mir_rd_cells_asked;
  reg [CELL_INDEX_W-1:0] mir_rd_cells_read;
  reg [HANDLE_W-1:0] mir_rd_cell;
  reg mir_rd_cell_known;
  reg [1:0] mir_cells_inflight;
  reg [1:0] mir_cells_held;

  wire mir_job_ready;

  // Bytes to copy: the frame, cut to the buffer size
  wire mir_desc_error = desc_data[DESC_W-1];
  wire [15:0] mir_desc_size = desc_data[BASE_W+:16];
  wire [BASE_W-1:0] mir_desc_base = desc_data[BASE_W-1:0];
  wire [BYTES_W-1:0] mir_rd_frame_bytes = {{(BYTES_W - LEN_W) {1'b0}}, mir_head_len};
  wire mir_rd_fits = (mir_desc_size >= mir_rd_frame_bytes);
  wire [BYTES_W-1:0] mir_rd_copy_bytes = mir_desc_error ? {BYTES_W{1'b0}} : (mir_rd_fits ? mir_rd_frame_bytes : mir_desc_size);
  wire [CELL_INDEX_W-1:0] mir_rd_copy_cells =
      mir_rd_copy_bytes[BYTES_W-1:CELL_LSB] + {{(CELL_INDEX_W - 1) {1'b0}}, |mir_rd_copy_bytes[CELL_LSB-1:0]};
  wire mir_rd_truncated = !mir_desc_error && !mir_rd_fits;

  wire mir_rd_idle = (mir_rd_state == R_IDLE);
  wire mir_rd_drop = mir_rd_idle && mir_head_valid && mir_head_dropped;
  wire mir_rd_start = mir_rd_idle && mir_head_valid && !mir_head_dropped && desc_valid && mir_job_ready;

  assign desc_ready = mir_rd_start;

  // Completion slot of the copy
  wire [SLOT_W-1:0] mir_rd_slot_index = mir_rd_slot & mir_slot_mask[SLOT_W-1:0];
  wire [LINE_W-1:0] mir_rd_line =
      mirror_base[HOST_ADDR_W-1:DESC_LSB] + {{(LINE_W - SLOT_W) {1'b0}}, mir_rd_slot_index};

  wire [FLAG_W-1:0] mir_rd_flags;
  assign mir_rd_flags[FLAG_DONE] = 1'b1;
  assign mir_rd_flags[FLAG_TRUNC] = mir_rd_truncated;
  assign mir_rd_flags[FLAG_DESC_ERR] = mir_desc_error;

  // Cells, at most two in flight or buffered
  wire mir_rd_cell_room = ({1'b0, mir_cells_inflight} + {1'b0, mir_cells_held}) < 3'd2;
  wire mir_rd_more_cells = (mir_rd_cells_asked != mir_rd_cells_needed);

  assign pbf_req_valid = (mir_rd_state == R_CELLS) && mir_rd_cell_known && mir_rd_more_cells && mir_rd_cell_room;
  assign pbf_req_cell = mir_rd_cell;

  wire mir_rd_req_fire = pbf_req_valid && pbf_req_ready;
  wire mir_rd_last_read = pbf_rsp_valid &&
      (mir_rd_cells_read + {{(CELL_INDEX_W - 1) {1'b0}}, 1'b1} == mir_rd_cells_needed);

  assign mir_head_pop = mir_rd_drop || mir_rd_start;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mir_rd_state <= R_IDLE;
      mir_rd_slot <= {SLOT_W{1'b0}};
      mir_rd_cells_needed <= {CELL_INDEX_W{1'b0}};
      mir_rd_cells_asked <= {CELL_INDEX_W{1'b0}};
      mir_rd_cells_read <= {CELL_INDEX_W{1'b0}};
      mir_rd_cell <= {HANDLE_W{1'b0}};
      mir_rd_cell_known <= 1'b0;
      mir_done <= 1'b0;
      evt_desc_err <= 1'b0;
      evt_trunc <= 1'b0;
    end else begin
      mir_done <= 1'b0;
      evt_desc_err <= 1'b0;
      evt_trunc <= 1'b0;

      if (mir_rd_drop) begin
        mir_done <= 1'b1;
      end

      if (mir_rd_start) begin
        mir_rd_slot <= mir_rd_slot + {{(SLOT_W - 1) {1'b0}}, 1'b1};
        mir_rd_cells_needed <= mir_rd_copy_cells;
        mir_rd_cells_asked <= {CELL_INDEX_W{1'b0}};
        mir_rd_cells_read <= {CELL_INDEX_W{1'b0}};
        mir_rd_cell <= mir_head_handle;
        mir_rd_cell_known <= 1'b1;
        evt_desc_err <= mir_desc_error;
        evt_trunc <= mir_rd_truncated;
        if (mir_rd_copy_bytes == {BYTES_W{1'b0}}) begin
          mir_done <= 1'b1;
        end else begin
          mir_rd_state <= R_CELLS;
        end
      end

      if (mir_rd_state == R_CELLS) begin
        if (mir_rd_req_fire) begin
          mir_rd_cells_asked <= mir_rd_cells_asked + 1'b1;
          mir_rd_cell_known  <= 1'b0;
        end else if (pbf_rsp_valid) begin
          mir_rd_cell <= pbf_rsp_next;
          mir_rd_cell_known <= 1'b1;
        end
        if (pbf_rsp_valid) begin
          mir_rd_cells_read <= mir_rd_cells_read + 1'b1;
        end
        if (mir_rd_last_read) begin
          mir_done <= 1'b1;
          mir_rd_state <= R_IDLE;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write queue, one entry per copy that has its descriptor

  wire mir_job_valid;
  wire mir_job_pop;
  wire [JOB_W-1:0] mir_job;
  wire [QUEUE_CNT_W-1:0] mir_job_count;

  mw_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(QUEUE_DEPTH),
      .CNT_W(QUEUE_CNT_W)
  ) u_jobs (
      .clk(clk),
      .rst_n(rst_n),
      .wr_valid(mir_rd_start),
      .wr_ready(mir_job_ready),
      .wr_data({
        mir_rd_line, mir_desc_base, mir_desc_size, mir_rd_copy_bytes, mir_head_len, mir_rd_flags
      }),
      .rd_valid(mir_job_valid),
      .rd_ready(mir_job_pop),
      .rd_data(mir_job),
      .count(mir_job_count)
  );

  wire [FLAG_W-1:0] mir_wr_flags = mir_job[FLAG_W-1:0];
  wire [LEN_W-1:0] mir_wr_frame_len = mir_job[FLAG_W+:LEN_W];
  wire [BYTES_W-1:0] mir_wr_copy_bytes = mir_job[FLAG_W+LEN_W+:BYTES_W];
  wire [15:0] mir_wr_buf_size = mir_job[FLAG_W+LEN_W+BYTES_W+:16];
  wire [BASE_W-1:0] mir_wr_buf_base = mir_job[FLAG_W+LEN_W+BYTES_W+16+:BASE_W];
  wire [LINE_W-1:0] mir_wr_line = mir_job[JOB_W-1-:LINE_W];

  // ---------------------------------------------------------------------------
  // Cell buffer, two entries in flops

  reg [PBF_CELL_W-1:0] mir_buf_data_0;
  reg [PBF_CELL_W-1:0] mir_buf_data_1;
  reg mir_buf_wr;
  reg mir_buf_rd;

  always @(posedge clk) begin
    if (pbf_rsp_valid && !mir_buf_wr) mir_buf_data_0 <= pbf_rsp_data;
    if (pbf_rsp_valid && mir_buf_wr) mir_buf_data_1 <= pbf_rsp_data;
  end

  wire [PBF_CELL_W-1:0] mir_buf_head = mir_buf_rd ? mir_buf_data_1 : mir_buf_data_0;

  // ---------------------------------------------------------------------------
  // Writer: data bursts, one per cell, then the completion

  reg [WSTATE_W-1:0] mir_wr_state;
  reg [CELL_INDEX_W-1:0] mir_wr_cells_sent;
  reg mir_wr_burst_open;
  reg [2:0] mir_wr_beat;
  reg [2:0] mir_wr_beats_last;

  wire [BYTES_W-1:0] mir_wr_sent_bytes = {mir_wr_cells_sent, {CELL_LSB{1'b0}}};
  wire [BYTES_W-1:0] mir_wr_left = mir_wr_copy_bytes - mir_wr_sent_bytes;
  wire [CELL_INDEX_W-1:0] mir_wr_cells_needed =
      mir_wr_copy_bytes[BYTES_W-1:CELL_LSB] + {{(CELL_INDEX_W - 1) {1'b0}}, |mir_wr_copy_bytes[CELL_LSB-1:0]};
  wire mir_wr_data_done = (mir_wr_cells_sent == mir_wr_cells_needed);
  wire [8:0] mir_wr_cell_bytes = (mir_wr_left >= CELL_BYTES) ? 9'd256 : mir_wr_left[8:0];
  wire [3:0] mir_wr_cell_beats = mir_wr_cell_bytes[8:5] + {3'd0, |mir_wr_cell_bytes[4:0]};
  wire mir_wr_copying = mir_job_valid && (mir_wr_state == W_DATA);
  wire mir_wr_data_burst = mir_wr_copying && !mir_wr_data_done && !mir_wr_burst_open && (mir_cells_held != 2'd0);
  wire mir_wr_completion_burst = mir_job_valid && (mir_wr_state == W_COMPLETION);

  assign burst_valid = mir_wr_data_burst || mir_wr_completion_burst;
  assign burst_addr = mir_wr_completion_burst ? {mir_wr_line, {DESC_LSB{1'b0}}} :
      {mir_wr_buf_base + {{(BASE_W - CELL_INDEX_W) {1'b0}}, mir_wr_cells_sent}, {CELL_LSB{1'b0}}};
  assign burst_len = mir_wr_completion_burst ? 8'd0 : {4'd0, mir_wr_cell_beats - 4'd1};
  assign burst_completion = mir_wr_completion_burst;

  wire mir_wr_w_fire = w_valid && w_ready;
  wire mir_cell_end = mir_wr_burst_open && mir_wr_w_fire && (mir_wr_beat == mir_wr_beats_last);
  wire mir_wr_completion_end = (mir_wr_state == W_COMPLETION_W) && w_ready;

  assign mir_job_pop = mir_wr_completion_end;

  // Beat data and strobes; the last beat of the copy keeps only its bytes
  reg [HOST_DATA_W-1:0] mir_wr_beat_data;
  integer i;

  always @* begin
    mir_wr_beat_data = mir_buf_head[0+:HOST_DATA_W];
    for (i = 1; i < CELL_BEATS; i = i + 1) begin
      if (mir_wr_beat == i[2:0]) begin
        mir_wr_beat_data = mir_buf_head[i*HOST_DATA_W+:HOST_DATA_W];
      end
    end
  end

  wire [4:0] mir_wr_tail_bytes = mir_wr_cell_bytes[4:0];
  wire mir_wr_tail_beat = (mir_wr_beat == mir_wr_beats_last) && (mir_wr_tail_bytes != 5'd0);
  wire [BEAT_BYTES-1:0] mir_wr_tail_strb = ~({BEAT_BYTES{1'b1}} << mir_wr_tail_bytes);

  // Completion: the descriptor fields, lengths and flags
  wire [HOST_DATA_W-1:0] mir_wr_completion = {
    88'd0,
    {(8 - FLAG_W) {1'b0}},
    mir_wr_flags,
    mir_wr_copy_bytes,
    {(BYTES_W - LEN_W) {1'b0}},
    mir_wr_frame_len,
    16'd0,
    16'd0,
    16'd0,
    mir_wr_buf_size,
    mir_wr_buf_base,
    {CELL_LSB{1'b0}}
  };

  assign w_valid = mir_wr_burst_open || (mir_wr_state == W_COMPLETION_W);
  assign w_data  = (mir_wr_state == W_COMPLETION_W) ? mir_wr_completion : mir_wr_beat_data;
  assign w_strb  = (mir_wr_burst_open && mir_wr_tail_beat) ? mir_wr_tail_strb : {BEAT_BYTES{1'b1}};
  assign w_last  = (mir_wr_state == W_COMPLETION_W) || (mir_wr_beat == mir_wr_beats_last);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mir_wr_state <= W_DATA;
      mir_wr_cells_sent <= {CELL_INDEX_W{1'b0}};
      mir_wr_burst_open <= 1'b0;
      mir_wr_beat <= 3'd0;
      mir_wr_beats_last <= 3'd0;
    end else begin
      case (mir_wr_state)
        W_DATA: begin
          if (mir_wr_copying && mir_wr_data_done && !mir_wr_burst_open)
            mir_wr_state <= W_COMPLETION;
        end
        W_COMPLETION: begin
          if (burst_ready) mir_wr_state <= W_COMPLETION_W;
        end
        W_COMPLETION_W: begin
          if (w_ready) mir_wr_state <= W_DATA;
        end
        default: mir_wr_state <= W_DATA;
      endcase

      if (mir_wr_completion_end) begin
        mir_wr_cells_sent <= {CELL_INDEX_W{1'b0}};
      end else if (mir_cell_end) begin
        mir_wr_cells_sent <= mir_wr_cells_sent + 1'b1;
      end

      if (mir_wr_data_burst && burst_ready) begin
        mir_wr_burst_open <= 1'b1;
        mir_wr_beat <= 3'd0;
        mir_wr_beats_last <= mir_wr_cell_beats[2:0] - 3'd1;
      end else if (mir_cell_end) begin
        mir_wr_burst_open <= 1'b0;
      end else if (mir_wr_burst_open && mir_wr_w_fire) begin
        mir_wr_beat <= mir_wr_beat + 3'd1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cell counts, shared by the reader and the writer

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mir_cells_inflight <= 2'd0;
      mir_cells_held <= 2'd0;
      mir_buf_wr <= 1'b0;
      mir_buf_rd <= 1'b0;
    end else begin
      mir_cells_inflight <= mir_cells_inflight + {1'b0, mir_rd_req_fire} - {1'b0, pbf_rsp_valid};
      mir_cells_held <= mir_cells_held + {1'b0, pbf_rsp_valid} - {1'b0, mir_cell_end};
      if (pbf_rsp_valid) mir_buf_wr <= !mir_buf_wr;
      if (mir_cell_end) mir_buf_rd <= !mir_buf_rd;
    end
  end

  // The bound checker reads the queue counts
  /* verilator lint_off UNUSEDSIGNAL */
  wire mir_unused = &{1'b0, mir_slot_mask[15:SLOT_W], mir_size[16], mirror_base[DESC_LSB-1:0], mir_queue_count, mir_job_count};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
