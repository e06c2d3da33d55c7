// Re-injection: reads the held frames of a drain from DRAM and sends them to mw_prs
//
// A drain job names a held-flow index and up to four of its slots in sequence
// order. It starts only after every hold move queued before it has had its
// last write accepted by mw_mem, so the reads see the frames. Read data waits
// in a buffer the size of mw_mem's credit, and the frame lengths kept at hold
// time cut it into frames. A frame streams out as its beats arrive once its
// header beats are in. A frame with an error response on a hold write or on a
// header beat is dropped whole here, and one with an error on a later beat is
// sent with rij_lost on its last beat, so that mw_prs gives its END the lost
// status. The index goes back to the allocator after the last frame of a job
// that releases it. Every frame of a kept job goes out with the job's epoch
// stamp.
module mw_tro_rij #(
    parameter integer JOBS = 4,
    parameter integer RBUF_BEATS = 288,
    parameter integer DRAINS = 4
) (
    clk,
    rst_n,
    len_wr_en,
    len_wr_slot,
    len_wr_len,
    len_wr_kept,
    len_wr_epoch,
    job_valid,
    job_ready,
    job_index,
    job_count,
    job_order,
    job_release,
    job_stamp,
    job_entry,
    job_kept,
    job_epoch,
    moved,
    written,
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
    rij_lost,
    rij_kept,
    rij_epoch,
    err_rd_en,
    err_rd_slot,
    err_rd_data,
    release_valid,
    release_index,
    frame_sent,
    sent_valid,
    sent_epoch,
    lost_valid,
    lost_entry,
    lost_kept,
    lost_epoch,
    held_err
);
  `include "mw_stream.vh"
  `include "mw_mem_if.vh"

  localparam integer HELD_SLOT_W = 16;
  localparam integer INDEX_W = 14;
  localparam integer DR_W = (DRAINS > 1) ? $clog2(DRAINS) : 1;
  localparam integer JOB_W = 1 + EPOCH_W + DR_W + INDEX_W + 3 + 8 + 1 + 16;
  localparam integer JOB_CNT_W = $clog2(JOBS + 1);
  localparam integer RBUF_ADDR_W = $clog2(RBUF_BEATS);
  localparam integer RBUF_CNT_W = $clog2(RBUF_BEATS + 1);
  localparam integer FRAMES = 8;
  localparam integer HELD_W = 1 + EPOCH_W + LEN_W;
  localparam integer FRAME_W = 2 + EPOCH_W + DR_W + LEN_W + 1 + INDEX_W;
  localparam integer BEATS_W = LEN_W - 6;
  // Beats that mw_prs parses for the START record
  localparam [BEATS_W-1:0] HEAD_BEATS = 4;
  localparam integer ARRIVE_W = BEATS_W + HELD_SLOT_W + 16;
  localparam integer JUDGE_W = HELD_SLOT_W + 16;

  localparam [1:0] RJ_IDLE = 2'd0;
  localparam [1:0] RJ_LEN = 2'd1;
  localparam [1:0] RJ_READ = 2'd2;

  input wire clk;
  input wire rst_n;

  input wire len_wr_en;
  input wire [HELD_SLOT_W-1:0] len_wr_slot;
  input wire [LEN_W-1:0] len_wr_len;
  input wire len_wr_kept;
  input wire [EPOCH_W-1:0] len_wr_epoch;

  input wire job_valid;
  output wire job_ready;
  input wire [INDEX_W-1:0] job_index;
  input wire [2:0] job_count;
  input wire [7:0] job_order;
  input wire job_release;
  input wire [15:0] job_stamp;
  input wire [DR_W-1:0] job_entry;
  input wire job_kept;
  input wire [EPOCH_W-1:0] job_epoch;
  input wire [15:0] moved;
  input wire [15:0] written;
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
  output wire rij_lost;
  output wire rij_kept;
  output wire [EPOCH_W-1:0] rij_epoch;

  // Write-error flag of a held slot, one cycle after the read
  output reg err_rd_en;
  output reg [HELD_SLOT_W-1:0] err_rd_slot;
  input wire err_rd_data;

  output wire release_valid;
  output wire [INDEX_W-1:0] release_index;
  output wire frame_sent;
  output reg sent_valid;
  output reg [EPOCH_W-1:0] sent_epoch;
  output reg lost_valid;
  output reg [DR_W-1:0] lost_entry;
  output reg lost_kept;
  output reg [EPOCH_W-1:0] lost_epoch;
  output reg held_err;

  // Kept mark, epoch stamp and frame length of every held slot
  reg rj_len_rd;
  reg [HELD_SLOT_W-1:0] rj_slot;
  wire [HELD_W-1:0] rj_held_data;
  wire [LEN_W-1:0] rj_len_data = rj_held_data[LEN_W-1:0];

  mw_ram_1r1w #(
      .WIDTH (HELD_W),
      .DEPTH (1 << HELD_SLOT_W),
      .ADDR_W(HELD_SLOT_W)
  ) u_len (
      .clk    (clk),
      .rd_en  (rj_len_rd),
      .rd_addr(rj_slot),
      .rd_data(rj_held_data),
      .wr_en  (len_wr_en),
      .wr_addr(len_wr_slot),
      .wr_data({len_wr_kept, len_wr_epoch, len_wr_len})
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
      .clk(clk),
      .rst_n(rst_n),
      .wr_valid(job_valid),
      .wr_ready(job_ready),
      .wr_data({
        job_kept, job_epoch, job_entry, job_index, job_count, job_order, job_release, job_stamp
      }),
      .rd_valid(head_valid),
      .rd_ready(head_take),
      .rd_data(head),
      .count(head_count)
  );

  wire head_kept = head[JOB_W-1];
  wire [EPOCH_W-1:0] head_epoch = head[JOB_W-2-:EPOCH_W];
  wire [DR_W-1:0] head_entry = head[28+INDEX_W+:DR_W];
  wire [INDEX_W-1:0] head_index = head[28+:INDEX_W];
  wire [2:0] head_num = head[25+:3];
  wire [7:0] head_order = head[17+:8];
  wire head_release = head[16];
  wire [15:0] head_stamp = head[15:0];

  // Moves queued before the job have had their writes accepted
  wire [15:0] head_lag = moved - head_stamp;
  wire head_ready = head_valid && !head_lag[15];

  reg [1:0] rj_state;
  reg rj_job_kept;
  reg [EPOCH_W-1:0] rj_job_epoch;
  reg [15:0] rj_stamp;
  reg [DR_W-1:0] rj_entry;
  reg [INDEX_W-1:0] rj_index;
  reg [2:0] rj_num;
  reg [2:0] rj_pos;
  reg [7:0] rj_order;
  reg rj_release;
  reg [DRAM_ADDR_W-1:0] rj_addr;
  reg [BEATS_W-1:0] rj_left;
  reg [BEATS_W-1:0] rj_beats;
  reg [LEN_W-1:0] rj_len;
  reg rj_kept;
  reg rj_slot_kept;
  reg [EPOCH_W-1:0] rj_epoch;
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
      rj_job_kept <= 1'b0;
      rj_job_epoch <= {EPOCH_W{1'b0}};
      rj_stamp <= 16'd0;
      rj_entry <= {DR_W{1'b0}};
      rj_index <= {INDEX_W{1'b0}};
      rj_num <= 3'd0;
      rj_pos <= 3'd0;
      rj_order <= 8'd0;
      rj_release <= 1'b0;
      rj_addr <= {DRAM_ADDR_W{1'b0}};
      rj_left <= {BEATS_W{1'b0}};
      rj_beats <= {BEATS_W{1'b0}};
      rj_len <= {LEN_W{1'b0}};
      rj_kept <= 1'b0;
      rj_slot_kept <= 1'b0;
      rj_epoch <= {EPOCH_W{1'b0}};
      rj_first <= 1'b0;
    end else begin
      rj_len_rd <= 1'b0;
      case (rj_state)
        RJ_IDLE: begin
          if (head_ready) begin
            rj_state <= RJ_LEN;
            rj_job_kept <= head_kept;
            rj_job_epoch <= head_epoch;
            rj_stamp <= head_stamp;
            rj_entry <= head_entry;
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
            rj_kept <= rj_job_kept || rj_held_data[HELD_W-1];
            rj_slot_kept <= rj_held_data[HELD_W-1];
            rj_epoch <= rj_job_kept ? rj_job_epoch : rj_held_data[LEN_W+:EPOCH_W];
            rj_left <= rj_len_up[LEN_W-1:6];
            rj_beats <= rj_len_up[LEN_W-1:6];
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

  // Frames issued and not yet sent: kept marks of the frame and of its slot,
  // epoch, drain entry, length, release flag and index. Each one is pushed with
  // its first burst.
  wire frame_valid;
  wire frame_take;
  wire [FRAME_W-1:0] frame_head;
  wire [3:0] frame_count;
  wire rj_push = rj_fire && rj_first;
  wire rj_last_frame = rj_release && (rj_pos + 3'd1 == rj_num);

  mw_fifo #(
      .WIDTH(FRAME_W),
      .DEPTH(FRAMES),
      .CNT_W(4)
  ) u_frames (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(rj_push),
      .wr_ready(frames_room),
      .wr_data ({rj_kept, rj_slot_kept, rj_epoch, rj_entry, rj_len, rj_last_frame, rj_index}),
      .rd_valid(frame_valid),
      .rd_ready(frame_take),
      .rd_data (frame_head),
      .count   (frame_count)
  );

  // Beats, slot and job stamp of the frames whose read data is still
  // arriving. Never fuller than the frame queue, because both take the same
  // pushes and this one pops first.
  wire arrive_valid;
  wire arrive_take;
  wire [ARRIVE_W-1:0] arrive_head;
  wire [3:0] arrive_count;
  wire arrive_room;

  mw_fifo #(
      .WIDTH(ARRIVE_W),
      .DEPTH(FRAMES),
      .CNT_W(4)
  ) u_arrive (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(rj_push),
      .wr_ready(arrive_room),
      .wr_data ({rj_beats, rj_slot, rj_stamp}),
      .rd_valid(arrive_valid),
      .rd_ready(arrive_take),
      .rd_data (arrive_head),
      .count   (arrive_count)
  );

  wire [BEATS_W-1:0] arrive_beats = arrive_head[ARRIVE_W-1-:BEATS_W];
  wire [HELD_SLOT_W-1:0] arrive_slot = arrive_head[16+:HELD_SLOT_W];
  wire [15:0] arrive_stamp = arrive_head[15:0];

  // Arrival: count the frame's beats and gather the error responses of its
  // header beats and of the rest apart
  reg [BEATS_W-1:0] ar_got;
  reg ar_head_err;
  reg ar_late_err;
  wire ar_in_head = (ar_got < HEAD_BEATS);
  wire [BEATS_W-1:0] ar_head_beats = (arrive_beats < HEAD_BEATS) ? arrive_beats : HEAD_BEATS;
  wire ar_first = mem_rdat_valid && (ar_got == {BEATS_W{1'b0}});
  wire ar_head_last = mem_rdat_valid && (ar_got + 8'd1 == ar_head_beats);
  wire ar_last = mem_rdat_valid && (ar_got + 8'd1 == arrive_beats);
  assign arrive_take = ar_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_got <= {BEATS_W{1'b0}};
      ar_head_err <= 1'b0;
      ar_late_err <= 1'b0;
    end else if (ar_last) begin
      ar_got <= {BEATS_W{1'b0}};
      ar_head_err <= 1'b0;
      ar_late_err <= 1'b0;
    end else if (mem_rdat_valid) begin
      ar_got <= ar_got + 8'd1;
      ar_head_err <= ar_head_err || (mem_rdat_err && ar_in_head);
      ar_late_err <= ar_late_err || (mem_rdat_err && !ar_in_head);
    end
  end

  // Frames whose first beat is in, waiting for the write-error flag of their
  // slot. mw_mem holds a read of a line until its write's B response, so the
  // flag is as good as always written by then, but we read it only once
  // written has reached the job's stamp.
  wire judge_valid;
  wire judge_take;
  wire [JUDGE_W-1:0] judge_head;
  wire [3:0] judge_count;
  wire judge_room;

  mw_fifo #(
      .WIDTH(JUDGE_W),
      .DEPTH(FRAMES),
      .CNT_W(4)
  ) u_judge (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(ar_first),
      .wr_ready(judge_room),
      .wr_data ({arrive_slot, arrive_stamp}),
      .rd_valid(judge_valid),
      .rd_ready(judge_take),
      .rd_data (judge_head),
      .count   (judge_count)
  );

  wire [15:0] judge_lag = written - judge_head[15:0];
  assign judge_take = judge_valid && !judge_lag[15];

  // The flag comes one cycle after err_rd_en
  reg ar_known;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_rd_en <= 1'b0;
      err_rd_slot <= {HELD_SLOT_W{1'b0}};
      ar_known <= 1'b0;
    end else begin
      err_rd_en <= judge_take;
      if (judge_take) begin
        err_rd_slot <= judge_head[16+:HELD_SLOT_W];
      end
      ar_known <= err_rd_en;
    end
  end

  // Write-error flag of each frame, 1 when a burst of its hold move failed
  wire done_valid;
  wire done_lost;
  wire [3:0] done_count;
  wire done_room;

  mw_fifo #(
      .WIDTH(1),
      .DEPTH(FRAMES),
      .CNT_W(4)
  ) u_done (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(ar_known),
      .wr_ready(done_room),
      .wr_data (err_rd_data),
      .rd_valid(done_valid),
      .rd_ready(frame_take),
      .rd_data (done_lost),
      .count   (done_count)
  );

  // Error on a header beat of each frame, known once those beats are in
  wire hdr_valid;
  wire hdr_lost;
  wire [3:0] hdr_count;
  wire hdr_room;

  mw_fifo #(
      .WIDTH(1),
      .DEPTH(FRAMES),
      .CNT_W(4)
  ) u_hdr (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(ar_head_last),
      .wr_ready(hdr_room),
      .wr_data (ar_head_err || mem_rdat_err),
      .rd_valid(hdr_valid),
      .rd_ready(frame_take),
      .rd_data (hdr_lost),
      .count   (hdr_count)
  );

  // Error on a later beat of each frame, known at its last beat
  wire late_valid;
  wire late_lost;
  wire [3:0] late_count;
  wire late_room;

  mw_fifo #(
      .WIDTH(1),
      .DEPTH(FRAMES),
      .CNT_W(4)
  ) u_late (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(ar_last),
      .wr_ready(late_room),
      .wr_data (ar_late_err || (mem_rdat_err && !ar_in_head)),
      .rd_valid(late_valid),
      .rd_ready(frame_take),
      .rd_data (late_lost),
      .count   (late_count)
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

  // Output: one frame at a time, cut at its length. A frame starts once its
  // write-error flag and its header beats are known good, and its beats then
  // leave as they arrive. mw_prs parses the START from the header beats, so an
  // error there would send another flow's record down the pipeline, and such a
  // frame is dropped here at one beat a cycle. An error on a later beat is only
  // known at the last beat, which waits for it and carries it to mw_prs as
  // rij_lost.
  wire out_kept = frame_head[FRAME_W-1];
  wire out_slot_kept = frame_head[FRAME_W-2];
  wire [EPOCH_W-1:0] out_epoch = frame_head[FRAME_W-3-:EPOCH_W];
  wire [DR_W-1:0] out_entry = frame_head[LEN_W+1+INDEX_W+:DR_W];
  wire [LEN_W-1:0] out_len = frame_head[1+INDEX_W+:LEN_W];
  wire out_release = frame_head[INDEX_W];
  reg [LEN_W-1:0] out_sent;
  wire [LEN_W-1:0] out_rest = out_len - out_sent;
  wire out_last = (out_rest <= 14'd64);
  wire [6:0] out_bytes = out_last ? out_rest[6:0] : 7'd64;
  wire out_known = frame_valid && done_valid && hdr_valid;
  wire out_lost = done_lost || hdr_lost;
  wire out_ready = beat_valid && out_known && (!out_last || late_valid);
  wire out_drop = out_ready && out_lost;

  assign rij_valid = out_ready && !out_lost;
  assign beat_take = (rij_valid && rij_ready) || out_drop;
  assign frame_take = beat_take && out_last;
  assign rij_data = beat_data;
  assign rij_last = out_last;
  assign rij_lost = out_last && late_lost;
  assign rij_keep = out_last ? ~(64'hFFFF_FFFF_FFFF_FFFF << out_bytes) : 64'hFFFF_FFFF_FFFF_FFFF;
  assign rij_kept = out_kept;
  assign rij_epoch = out_epoch;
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
  assign frame_sent = frame_take && !out_lost && !late_lost;

  // A frame of a kept job other than the kept frame itself is counted in again
  // under the job's epoch as mw_prs takes its first beat. The kept frame itself
  // stays counted from its first pass. A frame dropped here is reported as
  // lost, and one sent with rij_lost leaves through mw_vdt like any bad frame.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_valid <= 1'b0;
      sent_epoch <= {EPOCH_W{1'b0}};
      lost_valid <= 1'b0;
      lost_entry <= {DR_W{1'b0}};
      lost_kept  <= 1'b0;
      lost_epoch <= {EPOCH_W{1'b0}};
      held_err   <= 1'b0;
    end else begin
      sent_valid <= rij_valid && rij_ready && (out_sent == {LEN_W{1'b0}}) && out_kept &&
          !out_slot_kept;
      sent_epoch <= out_epoch;
      lost_valid <= frame_take && out_lost;
      lost_entry <= out_entry;
      lost_kept <= out_slot_kept;
      lost_epoch <= out_epoch;
      held_err <= frame_take && (out_lost || late_lost);
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire rij_unused = &{
    1'b0,
    head_count,
    head_lag[14:0],
    rj_len_up[5:0],
    frame_count,
    arrive_count,
    arrive_room,
    arrive_valid,
    judge_count,
    judge_room,
    judge_lag[14:0],
    done_count,
    done_room,
    hdr_count,
    hdr_room,
    late_count,
    late_room,
    beat_count,
    beat_room,
    mem_rdat_last
  };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
