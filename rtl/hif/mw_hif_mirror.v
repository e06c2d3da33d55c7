// Mirror copies: one frame at a time into the next buffer posted on the
// mirror descriptor ring
//
// A request takes the next posted descriptor, or is dropped when software has
// posted none. We read the descriptor over the host master, then read the
// frame's cells from the packet buffer at most two cells ahead of the writes and
// send each cell as one burst into the buffer. mir_done goes out as soon as
// the last cell needed has been read, so mw_vdt can free the frame while the
// writes finish. The descriptor slot is then overwritten with the completion.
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
    ar_valid,
    ar_ready,
    ar_addr,
    r_valid,
    r_data,
    r_resp,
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
    evt_drop,
    evt_desc_err,
    evt_trunc
);

  `include "mw_stream.vh"
  `include "mw_mem_if.vh"

  localparam integer STATE_W = 3;
  localparam [STATE_W-1:0] S_IDLE = 3'd0;
  localparam [STATE_W-1:0] S_DESC = 3'd1;
  localparam [STATE_W-1:0] S_DESC_WAIT = 3'd2;
  localparam [STATE_W-1:0] S_COPY = 3'd3;
  localparam [STATE_W-1:0] S_COMPLETION = 3'd4;
  localparam [STATE_W-1:0] S_COMPLETION_W = 3'd5;

  localparam [4:0] SIZE_LOG2_MAX = 5'd15;
  localparam integer SLOT_W = 15;
  localparam integer DESC_LSB = 5;
  localparam integer CELL_LSB = 8;
  localparam integer CELL_BEATS = PBF_CELL_W / HOST_DATA_W;
  localparam integer BEAT_BYTES = HOST_DATA_W / 8;
  localparam integer BYTES_W = 16;
  localparam integer CELL_INDEX_W = BYTES_W - CELL_LSB;
  localparam [BYTES_W-1:0] CELL_BYTES = 16'd256;

  // Completion flags
  localparam integer FLAG_DONE = 0;
  localparam integer FLAG_TRUNC = 1;
  localparam integer FLAG_DESC_ERR = 2;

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

  // Descriptor reads, one beat each
  output wire ar_valid;
  input wire ar_ready;
  output wire [HOST_ADDR_W-1:0] ar_addr;
  input wire r_valid;
  input wire [HOST_DATA_W-1:0] r_data;
  input wire [1:0] r_resp;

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

  output reg evt_drop;
  output reg evt_desc_err;
  output reg evt_trunc;

  reg mir_running;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mir_running <= 1'b0;
    end else begin
      mir_running <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Request and descriptor

  reg [STATE_W-1:0] mir_state;
  reg [15:0] mir_issue_index;
  reg [HANDLE_W-1:0] mir_handle_q;
  reg [LEN_W-1:0] mir_len_q;
  reg [HOST_ADDR_W-1:0] mir_desc_addr;
  reg [HOST_ADDR_W-1:CELL_LSB] mir_buf_base;
  reg [15:0] mir_buf_size;
  reg [BYTES_W-1:0] mir_copy_bytes;
  reg [7:0] mir_flags;

  wire [4:0] mir_size_log2 = (mirror_size_log2 > SIZE_LOG2_MAX) ? SIZE_LOG2_MAX : mirror_size_log2;
  wire [16:0] mir_size = 17'd1 << mir_size_log2;
  wire [15:0] mir_slot_mask = mir_size[15:0] - 16'd1;
  wire [SLOT_W-1:0] mir_slot = mir_issue_index[SLOT_W-1:0] & mir_slot_mask[SLOT_W-1:0];
  wire mir_posted = (mirror_post != mir_issue_index);

  wire mir_take = mir_valid && mir_ready;
  wire mir_r_take = (mir_state == S_DESC_WAIT) && r_valid;
  wire mir_r_error = (r_resp != 2'b00);

  // Bytes to copy: the frame, cut to the buffer size
  wire [BYTES_W-1:0] mir_frame_bytes = {{(BYTES_W - LEN_W) {1'b0}}, mir_len_q};
  wire [15:0] mir_desc_size = r_data[79:64];
  wire mir_fits = (mir_desc_size >= mir_frame_bytes);
  wire [BYTES_W-1:0] mir_take_bytes = mir_r_error ? {BYTES_W{1'b0}} :
      (mir_fits ? mir_frame_bytes : mir_desc_size);

  // The base is taken as 32-byte aligned, its low bits are ignored
  wire [HOST_ADDR_W-DESC_LSB-1:0] mir_desc_line =
      mirror_base[HOST_ADDR_W-1:DESC_LSB] + {{(HOST_ADDR_W - DESC_LSB - SLOT_W) {1'b0}}, mir_slot};

  assign mir_ready = mir_running && (mir_state == S_IDLE);
  assign ar_valid  = (mir_state == S_DESC);
  assign ar_addr   = mir_desc_addr;

  // ---------------------------------------------------------------------------
  // Cell reads, at most two cells in flight or buffered

  reg [CELL_INDEX_W-1:0] mir_cells_asked;
  reg [CELL_INDEX_W-1:0] mir_cells_read;
  reg [HANDLE_W-1:0] mir_cell;
  reg mir_cell_known;
  reg [1:0] mir_cells_inflight;
  reg [1:0] mir_cells_held;

  wire [CELL_INDEX_W-1:0] mir_cells_needed =
      mir_copy_bytes[BYTES_W-1:CELL_LSB] + {{(CELL_INDEX_W - 1) {1'b0}}, |mir_copy_bytes[CELL_LSB-1:0]};
  wire mir_cell_room = ({1'b0, mir_cells_inflight} + {1'b0, mir_cells_held}) < 3'd2;
  wire mir_more_cells = (mir_cells_asked != mir_cells_needed);

  assign pbf_req_valid = (mir_state == S_COPY) && mir_cell_known && mir_more_cells && mir_cell_room;
  assign pbf_req_cell = mir_cell;

  wire mir_req_fire = pbf_req_valid && pbf_req_ready;
  wire mir_last_read = pbf_rsp_valid &&
      (mir_cells_read + {{(CELL_INDEX_W - 1) {1'b0}}, 1'b1} == mir_cells_needed);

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
  // Data bursts, one per cell, then the completion

  reg [CELL_INDEX_W-1:0] mir_cells_sent;
  reg mir_burst_open;
  reg [2:0] mir_beat;
  reg [2:0] mir_beats_last;

  wire [BYTES_W-1:0] mir_sent_bytes = {mir_cells_sent, {CELL_LSB{1'b0}}};
  wire [BYTES_W-1:0] mir_left = mir_copy_bytes - mir_sent_bytes;
  wire [8:0] mir_cell_bytes = (mir_left >= CELL_BYTES) ? 9'd256 : mir_left[8:0];
  wire [3:0] mir_cell_beats = mir_cell_bytes[8:5] + {3'd0, |mir_cell_bytes[4:0]};
  wire mir_data_burst = (mir_state == S_COPY) && !mir_burst_open && (mir_cells_held != 2'd0);
  wire mir_completion_burst = (mir_state == S_COMPLETION);

  assign burst_valid = mir_data_burst || mir_completion_burst;
  assign burst_addr = mir_completion_burst ? mir_desc_addr :
      {mir_buf_base + {{(HOST_ADDR_W - CELL_LSB - CELL_INDEX_W) {1'b0}}, mir_cells_sent},
       {CELL_LSB{1'b0}}};
  assign burst_len = mir_completion_burst ? 8'd0 : {4'd0, mir_cell_beats - 4'd1};
  assign burst_completion = mir_completion_burst;

  wire mir_w_fire = w_valid && w_ready;
  wire mir_cell_end = mir_burst_open && mir_w_fire && (mir_beat == mir_beats_last);
  wire mir_copy_end = mir_cell_end && (mir_left <= CELL_BYTES);

  // Beat data and strobes; the last beat of the copy keeps only its bytes
  reg [HOST_DATA_W-1:0] mir_beat_data;
  integer i;

  always @* begin
    mir_beat_data = mir_buf_head[0+:HOST_DATA_W];
    for (i = 1; i < CELL_BEATS; i = i + 1) begin
      if (mir_beat == i[2:0]) begin
        mir_beat_data = mir_buf_head[i*HOST_DATA_W+:HOST_DATA_W];
      end
    end
  end

  wire [4:0] mir_tail_bytes = mir_cell_bytes[4:0];
  wire mir_tail_beat = (mir_beat == mir_beats_last) && (mir_tail_bytes != 5'd0);
  wire [BEAT_BYTES-1:0] mir_tail_strb = ~({BEAT_BYTES{1'b1}} << mir_tail_bytes);

  // Completion: the descriptor fields, lengths and flags
  wire [HOST_DATA_W-1:0] mir_completion = {
    88'd0,
    mir_flags,
    mir_copy_bytes,
    mir_frame_bytes,
    16'd0,
    16'd0,
    16'd0,
    mir_buf_size,
    mir_buf_base,
    {CELL_LSB{1'b0}}
  };

  assign w_valid = mir_burst_open || (mir_state == S_COMPLETION_W);
  assign w_data  = (mir_state == S_COMPLETION_W) ? mir_completion : mir_beat_data;
  assign w_strb  = (mir_burst_open && mir_tail_beat) ? mir_tail_strb : {BEAT_BYTES{1'b1}};
  assign w_last  = (mir_state == S_COMPLETION_W) || (mir_beat == mir_beats_last);

  // ---------------------------------------------------------------------------
  // State

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mir_state <= S_IDLE;
      mir_issue_index <= 16'd0;
      mir_handle_q <= {HANDLE_W{1'b0}};
      mir_len_q <= {LEN_W{1'b0}};
      mir_desc_addr <= {HOST_ADDR_W{1'b0}};
      mir_buf_base <= {(HOST_ADDR_W - CELL_LSB) {1'b0}};
      mir_buf_size <= 16'd0;
      mir_copy_bytes <= {BYTES_W{1'b0}};
      mir_flags <= 8'd0;
      mir_done <= 1'b0;
      evt_drop <= 1'b0;
      evt_desc_err <= 1'b0;
      evt_trunc <= 1'b0;
    end else begin
      mir_done <= 1'b0;
      evt_drop <= 1'b0;
      evt_desc_err <= 1'b0;
      evt_trunc <= 1'b0;
      case (mir_state)
        S_IDLE: begin
          if (mir_take) begin
            mir_handle_q <= mir_handle;
            mir_len_q <= mir_len;
            mir_desc_addr <= {mir_desc_line, {DESC_LSB{1'b0}}};
            if (mir_posted) begin
              mir_state <= S_DESC;
            end else begin
              mir_done <= 1'b1;
              evt_drop <= 1'b1;
            end
          end
        end
        S_DESC: begin
          if (ar_ready) mir_state <= S_DESC_WAIT;
        end
        S_DESC_WAIT: begin
          if (r_valid) begin
            mir_issue_index <= mir_issue_index + 16'd1;
            mir_buf_base <= r_data[HOST_ADDR_W-1:CELL_LSB];
            mir_buf_size <= mir_desc_size;
            mir_copy_bytes <= mir_take_bytes;
            mir_flags <= 8'd0;
            mir_flags[FLAG_DONE] <= 1'b1;
            mir_flags[FLAG_TRUNC] <= !mir_r_error && !mir_fits;
            mir_flags[FLAG_DESC_ERR] <= mir_r_error;
            evt_desc_err <= mir_r_error;
            evt_trunc <= !mir_r_error && !mir_fits;
            if (mir_take_bytes == {BYTES_W{1'b0}}) begin
              mir_done  <= 1'b1;
              mir_state <= S_COMPLETION;
            end else begin
              mir_state <= S_COPY;
            end
          end
        end
        S_COPY: begin
          if (mir_last_read) mir_done <= 1'b1;
          if (mir_copy_end) mir_state <= S_COMPLETION;
        end
        S_COMPLETION: begin
          if (burst_ready) mir_state <= S_COMPLETION_W;
        end
        S_COMPLETION_W: begin
          if (w_ready) mir_state <= S_IDLE;
        end
        default: mir_state <= S_IDLE;
      endcase
    end
  end

  // Cell reads and the cell buffer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mir_cells_asked <= {CELL_INDEX_W{1'b0}};
      mir_cells_read <= {CELL_INDEX_W{1'b0}};
      mir_cell <= {HANDLE_W{1'b0}};
      mir_cell_known <= 1'b0;
      mir_cells_inflight <= 2'd0;
      mir_cells_held <= 2'd0;
      mir_buf_wr <= 1'b0;
      mir_buf_rd <= 1'b0;
    end else begin
      if (mir_r_take) begin
        mir_cells_asked <= {CELL_INDEX_W{1'b0}};
        mir_cells_read <= {CELL_INDEX_W{1'b0}};
        mir_cell <= mir_handle_q;
        mir_cell_known <= 1'b1;
      end else begin
        if (mir_req_fire) begin
          mir_cells_asked <= mir_cells_asked + 1'b1;
          mir_cell_known  <= 1'b0;
        end else if (pbf_rsp_valid) begin
          mir_cell <= pbf_rsp_next;
          mir_cell_known <= 1'b1;
        end
        if (pbf_rsp_valid) begin
          mir_cells_read <= mir_cells_read + 1'b1;
        end
      end
      mir_cells_inflight <= mir_cells_inflight + {1'b0, mir_req_fire} - {1'b0, pbf_rsp_valid};
      mir_cells_held <= mir_cells_held + {1'b0, pbf_rsp_valid} - {1'b0, mir_cell_end};
      if (pbf_rsp_valid) mir_buf_wr <= !mir_buf_wr;
      if (mir_cell_end) mir_buf_rd <= !mir_buf_rd;
    end
  end

  // Bursts of the cells
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mir_cells_sent <= {CELL_INDEX_W{1'b0}};
      mir_burst_open <= 1'b0;
      mir_beat <= 3'd0;
      mir_beats_last <= 3'd0;
    end else begin
      if (mir_r_take) begin
        mir_cells_sent <= {CELL_INDEX_W{1'b0}};
      end else if (mir_cell_end) begin
        mir_cells_sent <= mir_cells_sent + 1'b1;
      end

      if (mir_data_burst && burst_ready) begin
        mir_burst_open <= 1'b1;
        mir_beat <= 3'd0;
        mir_beats_last <= mir_cell_beats[2:0] - 3'd1;
      end else if (mir_cell_end) begin
        mir_burst_open <= 1'b0;
      end else if (mir_burst_open && mir_w_fire) begin
        mir_beat <= mir_beat + 3'd1;
      end
    end
  end

  // The descriptor's upper bytes are reserved
  /* verilator lint_off UNUSEDSIGNAL */
  wire mir_unused = &{
    1'b0,
    r_data[HOST_DATA_W-1:80],
    r_data[CELL_LSB-1:0],
    mir_slot_mask[15:SLOT_W],
    mir_size[16],
    mirror_base[DESC_LSB-1:0]
  };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
