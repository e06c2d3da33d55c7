// Re-injection: reads the held frames of a drain from DRAM and sends them to mw_prs
//
// A drain job names a held-flow index and up to four of its slots in sequence
// order. It starts only after every hold move queued before it has had its
// last write accepted by mw_mem, so the reads see the frames. Read data waits
// in a buffer the size of mw_mem's credit, and the frame lengths kept at hold
// time cut it into frames. The index goes back to the allocator after the
// last beat of a job that releases it.
module mw_tro_rij #(
    parameter integer JOBS = 4,
    parameter integer RBUF_BEATS = 288
) (
    clk,
    rst_n,
    len_wr_en,
    len_wr_slot,
    len_wr_len,
    job_valid,
    job_ready,
    job_index,
    job_count,
    job_order,
    job_release,
    job_stamp,
    moved,
    held_base,
    mem_rd_valid,
    mem_rd_ready,
    mem_rd_addr,
    mem_rd_len,
    mem_rd_tag,
    mem_rdat_valid,
    mem_rdat_data,
    mem_rdat_last,
    mem_rdat_err,
    mem_rdat_free,
    rij_valid,
    rij_ready,
    rij_data,
    rij_keep,
    rij_last,
    release_valid,
    release_index,
    frame_sent,
    rd_err
);
  `include "mw_stream.vh"
  `include "mw_mem_if.vh"

  localparam integer HELD_SLOT_W = 16;
  localparam integer INDEX_W = 14;
  localparam integer JOB_W = INDEX_W + 3 + 8 + 1 + 16;
  localparam integer JOB_CNT_W = $clog2(JOBS + 1);
  localparam integer RBUF_ADDR_W = $clog2(RBUF_BEATS);
  localparam integer RBUF_CNT_W = $clog2(RBUF_BEATS + 1);
  localparam integer FRAMES = 8;
  localparam integer FRAME_W = LEN_W + 1 + INDEX_W;

  localparam [1:0] RJ_IDLE = 2'd0;
  localparam [1:0] RJ_LEN = 2'd1;
  localparam [1:0] RJ_READ = 2'd2;

  input wire clk;
  input wire rst_n;

  input wire len_wr_en;
  input wire [HELD_SLOT_W-1:0] len_wr_slot;
  input wire [LEN_W-1:0] len_wr_len;

  input wire job_valid;
  output wire job_ready;
  input wire [INDEX_W-1:0] job_index;
  input wire [2:0] job_count;
  input wire [7:0] job_order;
  input wire job_release;
  input wire [15:0] job_stamp;
  input wire [15:0] moved;
  input wire [DRAM_ADDR_W-1:0] held_base;

  output wire mem_rd_valid;
  input wire mem_rd_ready;
  output wire [DRAM_ADDR_W-1:0] mem_rd_addr;
  output wire [MEM_LEN_W-1:0] mem_rd_len;
  output wire [MEM_TAG_W-1:0] mem_rd_tag;
  input wire mem_rdat_valid;
  input wire [DRAM_DATA_W-1:0] mem_rdat_data;
  input wire mem_rdat_last;
  input wire mem_rdat_err;
  output wire mem_rdat_free;

  output wire rij_valid;
  input wire rij_ready;
  output wire [511:0] rij_data;
  output wire [63:0] rij_keep;
  output wire rij_last;

  output wire release_valid;
  output wire [INDEX_W-1:0] release_index;
  output wire frame_sent;
  output wire rd_err;

  // Frame length of every held slot
  reg rj_len_rd;
  reg [HELD_SLOT_W-1:0] rj_slot;
  wire [LEN_W-1:0] rj_len_data;

  mw_ram_1r1w #(
      .WIDTH (LEN_W),
      .DEPTH (1 << HELD_SLOT_W),
      .ADDR_W(HELD_SLOT_W)
  ) u_len (
      .clk    (clk),
      .rd_en  (rj_len_rd),
      .rd_addr(rj_slot),
      .rd_data(rj_len_data),
      .wr_en  (len_wr_en),
      .wr_addr(len_wr_slot),
      .wr_data(len_wr_len)
  );

  // Drain jobs
  wire head_valid;
  wire head_take;
  wire [JOB_W-1:0] head;
  wire [JOB_CNT_W-1:0] head_count;

  mw_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(JOBS),
      .CNT_W(JOB_CNT_W)
  ) u_jobs (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(job_valid),
      .wr_ready(job_ready),
      .wr_data ({job_index, job_count, job_order, job_release, job_stamp}),
      .rd_valid(head_valid),
      .rd_ready(head_take),
      .rd_data (head),
      .count   (head_count)
  );

  wire [INDEX_W-1:0] head_index = head[JOB_W-1-:INDEX_W];
  wire [2:0] head_num = head[25+:3];
  wire [7:0] head_order = head[17+:8];
  wire head_release = head[16];
  wire [15:0] head_stamp = head[15:0];

  // Moves queued before the job have had their writes accepted
  wire [15:0] head_lag = moved - head_stamp;
  wire head_ready = head_valid && !head_lag[15];

  reg [1:0] rj_state;
  reg [INDEX_W-1:0] rj_index;
  reg [2:0] rj_num;
  reg [2:0] rj_pos;
  reg [7:0] rj_order;
  reg rj_release;
  reg [DRAM_ADDR_W-1:0] rj_addr;
  reg [LEN_W-7:0] rj_left;
  reg [LEN_W-1:0] rj_len;
  reg rj_first;

  wire frames_room;
  assign head_take = (rj_state == RJ_IDLE) && head_ready;

  // Burst: up to the next 4 KiB boundary
  wire [6:0] rj_to_edge = 7'd64 - {1'b0, rj_addr[11:6]};
  wire [7:0] rj_burst = ({1'b0, rj_to_edge} < rj_left) ? {1'b0, rj_to_edge} : rj_left;
  wire rj_issue = (rj_state == RJ_READ) && (!rj_first || frames_room);
  wire rj_fire = rj_issue && mem_rd_ready;
  wire rj_frame_done = rj_fire && (rj_burst == rj_left);
  wire rj_job_done = rj_frame_done && (rj_pos + 3'd1 == rj_num);

  wire [HELD_SLOT_W-1:0] rj_next_slot = {rj_index, rj_order[2*(rj_pos+3'd1)+:2]};
  wire [HELD_SLOT_W-1:0] rj_head_slot = {head_index, head_order[1:0]};
  wire [LEN_W-1:0] rj_len_up = rj_len_data + 14'd63;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rj_state <= RJ_IDLE;
      rj_len_rd <= 1'b0;
      rj_slot <= {HELD_SLOT_W{1'b0}};
      rj_index <= {INDEX_W{1'b0}};
      rj_num <= 3'd0;
      rj_pos <= 3'd0;
      rj_order <= 8'd0;
      rj_release <= 1'b0;
      rj_addr <= {DRAM_ADDR_W{1'b0}};
      rj_left <= {(LEN_W - 6) {1'b0}};
      rj_len <= {LEN_W{1'b0}};
      rj_first <= 1'b0;
    end else begin
      rj_len_rd <= 1'b0;
      case (rj_state)
        RJ_IDLE: begin
          if (head_ready) begin
            rj_state <= RJ_LEN;
            rj_index <= head_index;
            rj_num <= head_num;
            rj_order <= head_order;
            rj_release <= head_release;
            rj_pos <= 3'd0;
            rj_slot <= rj_head_slot;
            rj_len_rd <= 1'b1;
          end
        end
        RJ_LEN: begin
          // Length read in flight; it lands at the end of this cycle
          if (!rj_len_rd) begin
            rj_state <= RJ_READ;
            rj_len <= rj_len_data;
            rj_left <= rj_len_up[LEN_W-1:6];
            rj_first <= 1'b1;
            rj_addr <= held_base + ({{(DRAM_ADDR_W - HELD_SLOT_W) {1'b0}}, rj_slot} << 13) +
                ({{(DRAM_ADDR_W - HELD_SLOT_W) {1'b0}}, rj_slot} << 10);
          end
        end
        RJ_READ: begin
          if (rj_fire) begin
            rj_first <= 1'b0;
            rj_addr  <= rj_addr + {26'd0, rj_burst, 6'd0};
            rj_left  <= rj_left - rj_burst;
            if (rj_job_done) begin
              rj_state <= RJ_IDLE;
            end else if (rj_frame_done) begin
              rj_state <= RJ_LEN;
              rj_pos <= rj_pos + 3'd1;
              rj_slot <= rj_next_slot;
              rj_len_rd <= 1'b1;
            end
          end
        end
        default: rj_state <= RJ_IDLE;
      endcase
    end
  end

  assign mem_rd_valid = rj_issue;
  assign mem_rd_addr  = rj_addr;
  assign mem_rd_len   = rj_burst - 8'd1;
  assign mem_rd_tag   = {MEM_TAG_W{1'b0}};

  // Frames issued and not yet sent: length, release flag and index
  wire frame_valid;
  wire frame_take;
  wire [FRAME_W-1:0] frame_head;
  wire [3:0] frame_count;

  mw_fifo #(
      .WIDTH(FRAME_W),
      .DEPTH(FRAMES),
      .CNT_W(4)
  ) u_frames (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(rj_fire && rj_first),
      .wr_ready(frames_room),
      .wr_data ({rj_len, rj_release && (rj_pos + 3'd1 == rj_num), rj_index}),
      .rd_valid(frame_valid),
      .rd_ready(frame_take),
      .rd_data (frame_head),
      .count   (frame_count)
  );

  // Read data buffer, as deep as mw_mem's credit for this client
  wire beat_valid;
  wire beat_take;
  wire [DRAM_DATA_W-1:0] beat_data;
  wire [RBUF_CNT_W-1:0] beat_count;
  wire beat_room;

  mw_fifo_ram #(
      .WIDTH (DRAM_DATA_W),
      .DEPTH (RBUF_BEATS),
      .ADDR_W(RBUF_ADDR_W),
      .CNT_W (RBUF_CNT_W)
  ) u_rbuf (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(mem_rdat_valid),
      .wr_ready(beat_room),
      .wr_data (mem_rdat_data),
      .rd_valid(beat_valid),
      .rd_ready(beat_take),
      .rd_data (beat_data),
      .count   (beat_count)
  );

  // Output: one frame at a time, cut at its length
  wire [LEN_W-1:0] out_len = frame_head[FRAME_W-1-:LEN_W];
  wire out_release = frame_head[INDEX_W];
  reg [LEN_W-1:0] out_sent;
  wire [LEN_W-1:0] out_rest = out_len - out_sent;
  wire out_last = (out_rest <= 14'd64);
  wire [6:0] out_bytes = out_last ? out_rest[6:0] : 7'd64;

  assign rij_valid = beat_valid && frame_valid;
  assign beat_take = rij_valid && rij_ready;
  assign frame_take = beat_take && out_last;
  assign rij_data = beat_data;
  assign rij_last = out_last;
  assign rij_keep = out_last ? ~(64'hFFFF_FFFF_FFFF_FFFF << out_bytes) : 64'hFFFF_FFFF_FFFF_FFFF;
  assign mem_rdat_free = beat_take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_sent <= {LEN_W{1'b0}};
    end else if (beat_take) begin
      out_sent <= out_last ? {LEN_W{1'b0}} : out_sent + 14'd64;
    end
  end

  assign release_valid = frame_take && out_release;
  assign release_index = frame_head[INDEX_W-1:0];
  assign frame_sent = frame_take;
  assign rd_err = mem_rdat_valid && mem_rdat_err;

  /* verilator lint_off UNUSEDSIGNAL */
  wire rij_unused = &{1'b0, head_count, head_lag[14:0], rj_len_up[5:0], frame_count, beat_count, beat_room, mem_rdat_last};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
