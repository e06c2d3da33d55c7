// Packet buffer writer: reservations, cell gather and cell accounting
//
// A reservation takes the head of the free list as the frame's handle and sets
// aside the rest of its cells in the available count (free cells minus cells
// reserved and not yet taken). Beats are gathered into two cell buffers. When
// a cell is full and the frame goes on, the next cell is taken from the free
// list at once, so the cell is written to its bank together with its link.
// The reserved cells a frame did not use are returned at its last beat.
module mw_pbf_wr #(
    parameter integer CELLS = 4096
) (
    clk,
    rst_n,
    init_done,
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
    free_valid,
    free_cell,
    free_pop,
    free_push,
    link_wr_en,
    link_wr_addr,
    link_wr_data,
    cell_wr_valid,
    cell_wr_cell,
    cell_wr_word,
    cell_wr_grant,
    pend_full,
    pend_cell,
    cur_handle,
    cur_bytes,
    cur_active,
    avail,
    rsv_wait
);

  `include "mw_stream.vh"
  `include "mw_mem_if.vh"

  localparam integer CELL_W = $clog2(CELLS);
  localparam integer COUNT_W = CELL_W + 1;
  localparam integer WORD_W = PBF_CELL_W + CELL_W;
  localparam integer CELL_BYTES_W = 9;
  localparam integer BEAT_BYTES_W = 7;
  localparam [COUNT_W-1:0] COUNT_ONE = 1;
  localparam [CELLS_W-1:0] CELLS_ONE = 1;
  localparam [1:0] BEAT_LAST = 2'd3;
  localparam [1:0] BEAT_ONE = 2'd1;
  localparam integer REINJ_KEEP = PBF_REINJ_CELLS;
  localparam [COUNT_W-1:0] REINJ_KEEP_COUNT = REINJ_KEEP[COUNT_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire init_done;

  input wire rsv_valid;
  output wire rsv_ready;
  input wire [CELLS_W-1:0] rsv_cells;
  input wire rsv_reinj;
  output wire [HANDLE_W-1:0] rsv_handle;

  input wire wr_valid;
  output wire wr_ready;
  input wire [PBF_BEAT_W-1:0] wr_data;
  input wire wr_last;
  input wire [BEAT_BYTES_W-1:0] wr_bytes;

  input wire free_valid;
  input wire [CELL_W-1:0] free_cell;
  output wire free_pop;
  input wire free_push;

  output wire link_wr_en;
  output wire [CELL_W-1:0] link_wr_addr;
  output wire [CELL_W-1:0] link_wr_data;

  output wire cell_wr_valid;
  output wire [CELL_W-1:0] cell_wr_cell;
  output wire [WORD_W-1:0] cell_wr_word;
  input wire cell_wr_grant;
  output wire [1:0] pend_full;
  output wire [2*CELL_W-1:0] pend_cell;

  output reg [HANDLE_W-1:0] cur_handle;
  output reg [LEN_W-1:0] cur_bytes;
  output reg cur_active;
  output reg [COUNT_W-1:0] avail;
  output wire rsv_wait;

  // Reservation waiting for its first beat
  reg pbf_pend_valid;
  reg [CELL_W-1:0] pbf_pend_handle;
  reg [CELLS_W-1:0] pbf_pend_left;

  // Frame being gathered
  reg pbf_act_valid;
  reg [CELLS_W-1:0] pbf_act_left;
  reg [CELL_W-1:0] pbf_act_cell;
  reg [1:0] pbf_beat;

  // Two cell buffers, filled at write_sel and drained at read_sel
  reg pbf_write_sel;
  reg pbf_read_sel;
  reg [1:0] pbf_buf_full;
  reg [1:0] pbf_buf_last;
  reg [CELL_W-1:0] pbf_buf_cell0;
  reg [CELL_W-1:0] pbf_buf_cell1;
  reg [CELL_W-1:0] pbf_buf_link0;
  reg [CELL_W-1:0] pbf_buf_link1;
  reg [CELL_BYTES_W-1:0] pbf_buf_bytes0;
  reg [CELL_BYTES_W-1:0] pbf_buf_bytes1;
  reg [PBF_CELL_W-1:0] pbf_buf_data0;
  reg [PBF_CELL_W-1:0] pbf_buf_data1;

  // Reservation check
  wire [CELLS_W-1:0] pbf_rsv_need = (rsv_cells == {CELLS_W{1'b0}}) ? CELLS_ONE : rsv_cells;
  wire [COUNT_W-1:0] pbf_rsv_need_count = {{(COUNT_W - CELLS_W) {1'b0}}, pbf_rsv_need};
  wire [COUNT_W-1:0] pbf_rsv_floor = pbf_rsv_need_count +
      (rsv_reinj ? {COUNT_W{1'b0}} : REINJ_KEEP_COUNT);
  wire pbf_writer_may_pop = pbf_act_valid && (pbf_beat == BEAT_LAST);

  // The free list gives one cell a cycle, so a reservation waits while the
  // writer may take the next cell of its frame.
  assign rsv_ready = init_done && !pbf_pend_valid && free_valid && !pbf_writer_may_pop &&
      (avail >= pbf_rsv_floor);
  assign rsv_handle = {{(HANDLE_W - CELL_W) {1'b0}}, free_cell};
  assign rsv_wait = init_done && rsv_valid && !rsv_ready;

  wire pbf_rsv_fire = rsv_valid && rsv_ready;

  // Beat acceptance
  wire pbf_first = !pbf_act_valid;
  wire [CELLS_W-1:0] pbf_left = pbf_first ? pbf_pend_left : pbf_act_left;
  wire pbf_cell_done = (pbf_beat == BEAT_LAST) || wr_last;
  wire pbf_need_cell = (pbf_beat == BEAT_LAST) && !wr_last;
  wire pbf_overrun = (pbf_left == {CELLS_W{1'b0}});
  wire pbf_can_take = free_valid && (!pbf_overrun || (avail != {COUNT_W{1'b0}}));
  wire pbf_buf_free = pbf_write_sel ? !pbf_buf_full[1] : !pbf_buf_full[0];

  assign wr_ready = init_done && pbf_buf_free && (pbf_act_valid || pbf_pend_valid) &&
      (!pbf_need_cell || pbf_can_take);

  wire pbf_wr_fire = wr_valid && wr_ready;
  wire pbf_take = pbf_wr_fire && pbf_need_cell;
  wire [CELL_W-1:0] pbf_cell = pbf_first ? pbf_pend_handle : pbf_act_cell;

  assign free_pop = pbf_rsv_fire || pbf_take;
  assign link_wr_en = pbf_take;
  assign link_wr_addr = pbf_cell;
  assign link_wr_data = free_cell;

  // Cell write request
  assign cell_wr_valid = pbf_read_sel ? pbf_buf_full[1] : pbf_buf_full[0];
  assign cell_wr_cell = pbf_read_sel ? pbf_buf_cell1 : pbf_buf_cell0;
  assign cell_wr_word = pbf_read_sel ? {pbf_buf_link1, pbf_buf_data1} :
      {pbf_buf_link0, pbf_buf_data0};
  assign pend_full = pbf_buf_full;
  assign pend_cell = {pbf_buf_cell1, pbf_buf_cell0};

  wire pbf_wrote = cell_wr_valid && cell_wr_grant;
  wire [CELL_BYTES_W-1:0] pbf_wrote_bytes = pbf_read_sel ? pbf_buf_bytes1 : pbf_buf_bytes0;
  wire pbf_wrote_last = pbf_read_sel ? pbf_buf_last[1] : pbf_buf_last[0];

  // Available count
  wire [COUNT_W-1:0] pbf_returned = (pbf_wr_fire && wr_last) ?
      {{(COUNT_W - CELLS_W) {1'b0}}, pbf_left} : {COUNT_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      avail <= {COUNT_W{1'b0}};
    end else begin
      avail <= avail - (pbf_rsv_fire ? pbf_rsv_need_count : {COUNT_W{1'b0}}) -
          ((pbf_take && pbf_overrun) ? COUNT_ONE : {COUNT_W{1'b0}}) +
          (free_push ? COUNT_ONE : {COUNT_W{1'b0}}) + pbf_returned;
    end
  end

  // Reservation and frame state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pbf_pend_valid <= 1'b0;
      pbf_pend_handle <= {CELL_W{1'b0}};
      pbf_pend_left <= {CELLS_W{1'b0}};
      pbf_act_valid <= 1'b0;
      pbf_act_left <= {CELLS_W{1'b0}};
      pbf_act_cell <= {CELL_W{1'b0}};
      pbf_beat <= 2'd0;
    end else begin
      if (pbf_rsv_fire) begin
        pbf_pend_valid  <= 1'b1;
        pbf_pend_handle <= free_cell;
        pbf_pend_left   <= pbf_rsv_need - CELLS_ONE;
      end else if (pbf_wr_fire && pbf_first) begin
        pbf_pend_valid <= 1'b0;
      end

      if (pbf_wr_fire) begin
        pbf_act_valid <= !wr_last;
        pbf_beat <= pbf_cell_done ? 2'd0 : pbf_beat + BEAT_ONE;
        if (pbf_take) begin
          pbf_act_cell <= free_cell;
          pbf_act_left <= pbf_overrun ? pbf_left : pbf_left - CELLS_ONE;
        end else begin
          pbf_act_cell <= pbf_cell;
          pbf_act_left <= pbf_left;
        end
      end
    end
  end

  // Cell buffers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pbf_write_sel  <= 1'b0;
      pbf_read_sel   <= 1'b0;
      pbf_buf_full   <= 2'b00;
      pbf_buf_last   <= 2'b00;
      pbf_buf_cell0  <= {CELL_W{1'b0}};
      pbf_buf_cell1  <= {CELL_W{1'b0}};
      pbf_buf_link0  <= {CELL_W{1'b0}};
      pbf_buf_link1  <= {CELL_W{1'b0}};
      pbf_buf_bytes0 <= {CELL_BYTES_W{1'b0}};
      pbf_buf_bytes1 <= {CELL_BYTES_W{1'b0}};
    end else begin
      if (pbf_wrote) begin
        pbf_read_sel <= !pbf_read_sel;
        pbf_buf_full[pbf_read_sel] <= 1'b0;
      end
      if (pbf_wr_fire) begin
        if (pbf_cell_done) begin
          pbf_write_sel <= !pbf_write_sel;
          pbf_buf_full[pbf_write_sel] <= 1'b1;
          pbf_buf_last[pbf_write_sel] <= wr_last;
        end
        if (pbf_write_sel) begin
          pbf_buf_cell1 <= pbf_cell;
          pbf_buf_link1 <= free_cell;
          pbf_buf_bytes1 <= ((pbf_beat == 2'd0) ? {CELL_BYTES_W{1'b0}} : pbf_buf_bytes1) +
              {{(CELL_BYTES_W - BEAT_BYTES_W) {1'b0}}, wr_bytes};
        end else begin
          pbf_buf_cell0 <= pbf_cell;
          pbf_buf_link0 <= free_cell;
          pbf_buf_bytes0 <= ((pbf_beat == 2'd0) ? {CELL_BYTES_W{1'b0}} : pbf_buf_bytes0) +
              {{(CELL_BYTES_W - BEAT_BYTES_W) {1'b0}}, wr_bytes};
        end
      end
    end
  end

  // Cell data, qualified by the full bits
  always @(posedge clk) begin
    if (pbf_wr_fire) begin
      if (pbf_write_sel) begin
        pbf_buf_data1[pbf_beat*PBF_BEAT_W+:PBF_BEAT_W] <= wr_data;
      end else begin
        pbf_buf_data0[pbf_beat*PBF_BEAT_W+:PBF_BEAT_W] <= wr_data;
      end
    end
  end

  // Progress of the newest frame. A cell write always takes its bank, so the
  // last cell of a frame is written at the latest in the cycle in which the
  // next frame's first beat is taken, and no cell of an older frame is
  // written after the switch.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_handle <= {HANDLE_W{1'b0}};
      cur_bytes  <= {LEN_W{1'b0}};
      cur_active <= 1'b0;
    end else if (pbf_wr_fire && pbf_first) begin
      cur_handle <= {{(HANDLE_W - CELL_W) {1'b0}}, pbf_pend_handle};
      cur_bytes  <= {LEN_W{1'b0}};
      cur_active <= 1'b1;
    end else if (pbf_wrote) begin
      cur_bytes <= cur_bytes + {{(LEN_W - CELL_BYTES_W) {1'b0}}, pbf_wrote_bytes};
      if (pbf_wrote_last) begin
        cur_active <= 1'b0;
      end
    end
  end

endmodule
