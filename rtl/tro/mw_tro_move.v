// Hold move: copies a held frame from the packet buffer to its DRAM held slot
//
// Jobs wait in a small queue. For each cell we read the packet buffer, then
// write the cell's beats to DRAM as one burst of at most four beats, so a
// burst never waits for the packet buffer and never crosses 4 KiB. After the
// last cell the frame's cells are freed, for a job marked to wait only once
// seen has reached its stamp. moved counts jobs whose last write has been
// accepted by mw_mem, so a later read of the slot sees the data. The B
// responses come back in request order, and at a frame's last one we write
// whether any of them was an error to the write-error RAM of its slot and
// count the job in written.
module mw_tro_move #(
    parameter integer JOBS = 8
) (
    clk,
    rst_n,
    job_valid,
    job_ready,
    job_slot,
    job_handle,
    job_cells,
    job_len,
    job_wait,
    job_stamp,
    seen,
    held_base,
    pbf_req_valid,
    pbf_req_ready,
    pbf_req_cell,
    pbf_rsp_valid,
    pbf_rsp_data,
    pbf_rsp_next,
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
    mem_b_err,
    free_valid,
    free_ready,
    free_head,
    free_cells,
    moved,
    written,
    err_rd_en,
    err_rd_slot,
    err_rd_data
);
  `include "mw_stream.vh"
  `include "mw_mem_if.vh"

  localparam integer HELD_SLOT_W = 16;
  localparam integer JOB_W = 17 + HELD_SLOT_W + HANDLE_W + CELLS_W + LEN_W;
  localparam integer JOB_CNT_W = $clog2(JOBS + 1);
  localparam integer WRITES = 64;
  localparam integer WRITE_W = HELD_SLOT_W + 1;

  localparam [2:0] MV_IDLE = 3'd0;
  localparam [2:0] MV_REQ = 3'd1;
  localparam [2:0] MV_WAIT = 3'd2;
  localparam [2:0] MV_AW = 3'd3;
  localparam [2:0] MV_W = 3'd4;
  localparam [2:0] MV_FREE = 3'd5;

  input wire clk;
  input wire rst_n;

  input wire job_valid;
  output wire job_ready;
  input wire [HELD_SLOT_W-1:0] job_slot;
  input wire [HANDLE_W-1:0] job_handle;
  input wire [CELLS_W-1:0] job_cells;
  input wire [LEN_W-1:0] job_len;
  input wire job_wait;
  input wire [15:0] job_stamp;
  input wire [15:0] seen;
  input wire [DRAM_ADDR_W-1:0] held_base;

  output wire pbf_req_valid;
  input wire pbf_req_ready;
  output wire [HANDLE_W-1:0] pbf_req_cell;
  input wire pbf_rsp_valid;
  input wire [PBF_CELL_W-1:0] pbf_rsp_data;
  input wire [HANDLE_W-1:0] pbf_rsp_next;

  output wire mem_wr_valid;
  input wire mem_wr_ready;
  output wire [DRAM_ADDR_W-1:0] mem_wr_addr;
  output wire [MEM_LEN_W-1:0] mem_wr_len;
  output wire [MEM_TAG_W-1:0] mem_wr_tag;
  output wire mem_wdat_valid;
  input wire mem_wdat_ready;
  output wire [DRAM_DATA_W-1:0] mem_wdat_data;
  output wire mem_wdat_last;
  input wire mem_b_valid;
  input wire mem_b_err;

  output wire free_valid;
  input wire free_ready;
  output wire [HANDLE_W-1:0] free_head;
  output wire [CELLS_W-1:0] free_cells;

  output reg [15:0] moved;
  output reg [15:0] written;

  // Write-error flag of a held slot, one cycle after the read
  input wire err_rd_en;
  input wire [HELD_SLOT_W-1:0] err_rd_slot;
  output wire err_rd_data;

  // Job queue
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
      .wr_data ({job_wait, job_stamp, job_slot, job_handle, job_cells, job_len}),
      .rd_valid(head_valid),
      .rd_ready(head_take),
      .rd_data (head),
      .count   (head_count)
  );

  wire head_wait = head[JOB_W-1];
  wire [15:0] head_stamp = head[JOB_W-2-:16];
  wire [HELD_SLOT_W-1:0] head_slot = head[JOB_W-18-:HELD_SLOT_W];
  wire [HANDLE_W-1:0] head_handle = head[CELLS_W+LEN_W+:HANDLE_W];
  wire [CELLS_W-1:0] head_cells = head[LEN_W+:CELLS_W];
  wire [LEN_W-1:0] head_len = head[LEN_W-1:0];

  // Slot h starts at base + 9,216h = base + 8,192h + 1,024h
  wire [DRAM_ADDR_W-1:0] head_addr = held_base +
      ({{(DRAM_ADDR_W - HELD_SLOT_W) {1'b0}}, head_slot} << 13) +
      ({{(DRAM_ADDR_W - HELD_SLOT_W) {1'b0}}, head_slot} << 10);

  // Beats of the frame, 64 bytes each
  wire [LEN_W-1:0] head_len_up = head_len + 14'd63;
  wire [LEN_W-7:0] head_beats = head_len_up[LEN_W-1:6];

  reg [2:0] mv_state;
  reg [HELD_SLOT_W-1:0] mv_slot;
  reg [HANDLE_W-1:0] mv_handle;
  reg [CELLS_W-1:0] mv_cells;
  reg [HANDLE_W-1:0] mv_cell;
  reg [DRAM_ADDR_W-1:0] mv_addr;
  reg [LEN_W-7:0] mv_left;
  reg [2:0] mv_beat;
  reg [PBF_CELL_W-1:0] mv_data;
  reg mv_wait;
  reg [15:0] mv_stamp;

  // seen has reached the stamp, modulo 2^16
  wire [15:0] mv_lag = seen - mv_stamp;
  wire mv_free_ok = !mv_wait || !mv_lag[15];

  // Beats of this cell: four, or what is left of the frame
  wire mv_last_cell = (mv_left <= 8'd4);
  wire [2:0] mv_cell_beats = mv_last_cell ? mv_left[2:0] : 3'd4;

  // Bursts waiting for their B response, at most mw_mem's 64 outstanding writes
  wire mv_aw_room;
  wire mv_aw_fire = (mv_state == MV_AW) && mv_aw_room && mem_wr_ready;
  wire mv_b_head_valid;
  wire [WRITE_W-1:0] mv_b_head;
  wire [6:0] mv_b_count;

  mw_fifo_ram #(
      .WIDTH (WRITE_W),
      .DEPTH (WRITES),
      .ADDR_W(6),
      .CNT_W (7)
  ) u_writes (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(mv_aw_fire),
      .wr_ready(mv_aw_room),
      .wr_data ({mv_slot, mv_last_cell}),
      .rd_valid(mv_b_head_valid),
      .rd_ready(mem_b_valid),
      .rd_data (mv_b_head),
      .count   (mv_b_count)
  );

  // Error of the frame's bursts so far, written at its last B
  wire mv_b_last = mv_b_head[0];
  wire [HELD_SLOT_W-1:0] mv_b_slot = mv_b_head[WRITE_W-1:1];
  reg mv_b_err;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mv_b_err <= 1'b0;
      written  <= 16'd0;
    end else if (mem_b_valid) begin
      mv_b_err <= !mv_b_last && (mv_b_err || mem_b_err);
      if (mv_b_last) begin
        written <= written + 16'd1;
      end
    end
  end

  mw_ram_1r1w #(
      .WIDTH (1),
      .DEPTH (1 << HELD_SLOT_W),
      .ADDR_W(HELD_SLOT_W)
  ) u_errors (
      .clk    (clk),
      .rd_en  (err_rd_en),
      .rd_addr(err_rd_slot),
      .rd_data(err_rd_data),
      .wr_en  (mem_b_valid && mv_b_last),
      .wr_addr(mv_b_slot),
      .wr_data(mv_b_err || mem_b_err)
  );

  assign head_take = (mv_state == MV_IDLE) && head_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mv_state <= MV_IDLE;
      mv_slot <= {HELD_SLOT_W{1'b0}};
      mv_handle <= {HANDLE_W{1'b0}};
      mv_cells <= {CELLS_W{1'b0}};
      mv_cell <= {HANDLE_W{1'b0}};
      mv_addr <= {DRAM_ADDR_W{1'b0}};
      mv_left <= {(LEN_W - 6) {1'b0}};
      mv_beat <= 3'd0;
      mv_wait <= 1'b0;
      mv_stamp <= 16'd0;
      moved <= 16'd0;
    end else begin
      case (mv_state)
        MV_IDLE: begin
          if (head_valid) begin
            mv_state  <= MV_REQ;
            mv_slot   <= head_slot;
            mv_handle <= head_handle;
            mv_cells  <= head_cells;
            mv_cell   <= head_handle;
            mv_addr   <= head_addr;
            mv_left   <= head_beats;
            mv_wait   <= head_wait;
            mv_stamp  <= head_stamp;
          end
        end
        MV_REQ: begin
          if (pbf_req_ready) begin
            mv_state <= MV_WAIT;
          end
        end
        MV_WAIT: begin
          if (pbf_rsp_valid) begin
            mv_state <= MV_AW;
            mv_cell  <= pbf_rsp_next;
          end
        end
        MV_AW: begin
          if (mv_aw_fire) begin
            mv_state <= MV_W;
            mv_beat  <= 3'd0;
            if (mv_last_cell) begin
              moved <= moved + 16'd1;
            end
          end
        end
        MV_W: begin
          if (mem_wdat_ready) begin
            mv_beat <= mv_beat + 3'd1;
            if (mv_beat + 3'd1 == mv_cell_beats) begin
              mv_addr  <= mv_addr + 40'd256;
              mv_left  <= mv_left - {{(LEN_W - 9) {1'b0}}, mv_cell_beats};
              mv_state <= mv_last_cell ? MV_FREE : MV_REQ;
            end
          end
        end
        MV_FREE: begin
          if (free_ready && mv_free_ok) begin
            mv_state <= MV_IDLE;
          end
        end
        default: mv_state <= MV_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if ((mv_state == MV_WAIT) && pbf_rsp_valid) begin
      mv_data <= pbf_rsp_data;
    end
  end

  assign pbf_req_valid = (mv_state == MV_REQ);
  assign pbf_req_cell = mv_cell;

  assign mem_wr_valid = (mv_state == MV_AW) && mv_aw_room;
  assign mem_wr_addr = mv_addr;
  assign mem_wr_len = {5'd0, mv_cell_beats - 3'd1};
  assign mem_wr_tag = {MEM_TAG_W{1'b0}};
  assign mem_wdat_valid = (mv_state == MV_W);
  assign mem_wdat_data = mv_data[mv_beat[1:0]*DRAM_DATA_W+:DRAM_DATA_W];
  assign mem_wdat_last = (mv_beat + 3'd1 == mv_cell_beats);

  assign free_valid = (mv_state == MV_FREE) && mv_free_ok;
  assign free_head = mv_handle;
  assign free_cells = mv_cells;

  /* verilator lint_off UNUSEDSIGNAL */
  wire move_unused = &{1'b0, head_count, head_len_up[5:0], mv_lag[14:0], mv_b_head_valid, mv_b_count};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
