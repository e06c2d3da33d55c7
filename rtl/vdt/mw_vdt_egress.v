// Egress of passed frames and the release of every frame's cells
//
// Passed frames are read from the packet buffer a cell at a time and sent on
// m_axis in queue order at up to 64 bytes a cycle. The next cell of a frame is
// known only from the previous response, so we request it as soon as that
// response arrives, and the first cell of the next frame as soon as the last
// cell of the current one is requested. A request is made only when the cell
// buffer has room for its response, because responses cannot be held off.
// Sent frames and dropped frames share the free port. Each frame carries a
// tag (its epoch and mirror fields) that leaves with its free.
module mw_vdt_egress (
    clk,
    rst_n,
    pass_valid,
    pass_ready,
    pass_handle,
    pass_cells,
    pass_len,
    pass_tag,
    drop_valid,
    drop_ready,
    drop_handle,
    drop_cells,
    drop_tag,
    pbf_req_valid,
    pbf_req_ready,
    pbf_req_cell,
    pbf_rsp_valid,
    pbf_rsp_data,
    pbf_rsp_next,
    free_valid,
    free_ready,
    free_head,
    free_cells,
    m_axis_tdata,
    m_axis_tkeep,
    m_axis_tlast,
    m_axis_tvalid,
    m_axis_tready,
    free_tag
);
  parameter integer CELL_BUFFER = 3;
  parameter integer TAG_W = 8;

  `include "mw_stream.vh"
  `include "mw_mem_if.vh"

  localparam integer BUF_W = (CELL_BUFFER > 1) ? $clog2(CELL_BUFFER) : 1;
  localparam integer COUNT_W = $clog2(CELL_BUFFER + 1);
  localparam integer LAST_ENTRY = CELL_BUFFER - 1;
  localparam [BUF_W-1:0] BUF_LAST = LAST_ENTRY[BUF_W-1:0];
  localparam [BUF_W-1:0] BUF_ONE = 1;
  localparam [COUNT_W-1:0] COUNT_ONE = 1;
  localparam [COUNT_W-1:0] COUNT_FULL = CELL_BUFFER[COUNT_W-1:0];

  localparam integer CELL_BYTES_W = 9;
  localparam [LEN_W-1:0] CELL_BYTES = 14'd256;
  localparam [CELL_BYTES_W-1:0] BEAT_BYTES = 9'd64;

  // Cell entry: bytes in the cell, last cell of its frame, release fields
  localparam integer META_W = CELL_BYTES_W + 1 + HANDLE_W + CELLS_W + TAG_W;
  localparam integer REL_W = HANDLE_W + CELLS_W + TAG_W;

  input wire clk;
  input wire rst_n;

  // Passed frames in stream order
  input wire pass_valid;
  output wire pass_ready;
  input wire [HANDLE_W-1:0] pass_handle;
  input wire [CELLS_W-1:0] pass_cells;
  input wire [LEN_W-1:0] pass_len;
  input wire [TAG_W-1:0] pass_tag;

  // Dropped frames
  input wire drop_valid;
  output wire drop_ready;
  input wire [HANDLE_W-1:0] drop_handle;
  input wire [CELLS_W-1:0] drop_cells;
  input wire [TAG_W-1:0] drop_tag;

  // Packet buffer egress client
  output wire pbf_req_valid;
  input wire pbf_req_ready;
  output wire [HANDLE_W-1:0] pbf_req_cell;
  input wire pbf_rsp_valid;
  input wire [PBF_CELL_W-1:0] pbf_rsp_data;
  input wire [HANDLE_W-1:0] pbf_rsp_next;
  output wire free_valid;
  input wire free_ready;
  output wire [HANDLE_W-1:0] free_head;
  output wire [CELLS_W-1:0] free_cells;

  // Switch side
  output reg [511:0] m_axis_tdata;
  output reg [63:0] m_axis_tkeep;
  output reg m_axis_tlast;
  output reg m_axis_tvalid;
  input wire m_axis_tready;

  output wire [TAG_W-1:0] free_tag;

  integer i;

  // ---------------------------------------------------------------------------
  // Cell requests

  reg egr_active;
  reg egr_known;
  reg [HANDLE_W-1:0] egr_cell;
  reg [LEN_W-1:0] egr_remain;
  reg [REL_W-1:0] egr_release;
  reg [COUNT_W-1:0] egr_inflight;
  reg [COUNT_W-1:0] egr_buffered;

  wire egr_room = (egr_inflight + egr_buffered) != COUNT_FULL;
  wire egr_last_cell = (egr_remain <= CELL_BYTES);
  wire egr_req_fire = pbf_req_valid && pbf_req_ready;
  wire egr_load = pass_valid && pass_ready;

  assign pbf_req_valid = egr_active && egr_known && egr_room;
  assign pbf_req_cell = egr_cell;
  assign pass_ready = !egr_active || (egr_req_fire && egr_last_cell);

  wire [CELL_BYTES_W-1:0] egr_req_bytes =
      egr_last_cell ? egr_remain[CELL_BYTES_W-1:0] : CELL_BYTES[CELL_BYTES_W-1:0];

  // Responses come back in request order, so the entry of each request waits
  // in a small queue until its cell arrives.
  wire egr_meta_valid;
  wire [META_W-1:0] egr_meta;
  wire egr_meta_ready;
  wire [COUNT_W:0] egr_meta_count;

  mw_fifo #(
      .WIDTH(META_W),
      .DEPTH(CELL_BUFFER),
      .CNT_W(COUNT_W + 1)
  ) u_meta (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(egr_req_fire),
      .wr_ready(egr_meta_ready),
      .wr_data ({egr_req_bytes, egr_last_cell, egr_release}),
      .rd_valid(egr_meta_valid),
      .rd_ready(pbf_rsp_valid),
      .rd_data (egr_meta),
      .count   (egr_meta_count)
  );

  wire egr_rsp_last = egr_meta[REL_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egr_active <= 1'b0;
      egr_known <= 1'b0;
      egr_cell <= {HANDLE_W{1'b0}};
      egr_remain <= {LEN_W{1'b0}};
      egr_release <= {REL_W{1'b0}};
    end else begin
      if (egr_load) begin
        egr_active <= 1'b1;
        egr_known <= 1'b1;
        egr_cell <= pass_handle;
        egr_remain <= pass_len;
        egr_release <= {pass_handle, pass_cells, pass_tag};
      end else if (egr_req_fire) begin
        egr_active <= !egr_last_cell;
        egr_known  <= 1'b0;
        egr_remain <= egr_remain - CELL_BYTES;
      end else if (pbf_rsp_valid && !egr_rsp_last) begin
        egr_known <= 1'b1;
        egr_cell  <= pbf_rsp_next;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cell buffer

  // Entries are flops, one register each, so synthesis infers no memory
  reg [CELL_BUFFER*PBF_CELL_W-1:0] egr_buf_data;
  reg [CELL_BUFFER*META_W-1:0] egr_buf_meta;
  reg [BUF_W-1:0] egr_wr_ptr;
  reg [BUF_W-1:0] egr_rd_ptr;
  reg [1:0] egr_beat;

  wire [PBF_CELL_W-1:0] egr_head_data = egr_buf_data[egr_rd_ptr*PBF_CELL_W+:PBF_CELL_W];
  wire [META_W-1:0] egr_head_meta = egr_buf_meta[egr_rd_ptr*META_W+:META_W];
  wire [CELL_BYTES_W-1:0] egr_head_bytes = egr_head_meta[META_W-1-:CELL_BYTES_W];
  wire egr_head_frame_last = egr_head_meta[REL_W];
  wire [REL_W-1:0] egr_head_release = egr_head_meta[REL_W-1:0];

  wire [CELL_BYTES_W-1:0] egr_beat_offset = {1'b0, egr_beat, 6'd0};
  wire [CELL_BYTES_W-1:0] egr_beat_left = egr_head_bytes - egr_beat_offset;
  wire egr_cell_end = (egr_beat_left <= BEAT_BYTES);
  wire egr_frame_end = egr_cell_end && egr_head_frame_last;

  // Release queue of sent frames
  wire egr_sent_ready;
  wire egr_sent_valid;
  wire egr_sent_take;
  wire [REL_W-1:0] egr_sent;
  wire [1:0] egr_sent_count;

  wire egr_out_load = !m_axis_tvalid || m_axis_tready;
  wire egr_have = (egr_buffered != {COUNT_W{1'b0}});
  wire egr_beat_go = egr_out_load && egr_have && (!egr_frame_end || egr_sent_ready);
  wire egr_pop = egr_beat_go && egr_cell_end;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egr_wr_ptr <= {BUF_W{1'b0}};
      egr_rd_ptr <= {BUF_W{1'b0}};
      egr_beat <= 2'd0;
      egr_inflight <= {COUNT_W{1'b0}};
      egr_buffered <= {COUNT_W{1'b0}};
    end else begin
      if (pbf_rsp_valid) begin
        egr_wr_ptr <= (egr_wr_ptr == BUF_LAST) ? {BUF_W{1'b0}} : egr_wr_ptr + BUF_ONE;
      end
      if (egr_pop) begin
        egr_rd_ptr <= (egr_rd_ptr == BUF_LAST) ? {BUF_W{1'b0}} : egr_rd_ptr + BUF_ONE;
        egr_beat   <= 2'd0;
      end else if (egr_beat_go) begin
        egr_beat <= egr_beat + 2'd1;
      end
      egr_inflight <= egr_inflight + (egr_req_fire ? COUNT_ONE : {COUNT_W{1'b0}}) -
          (pbf_rsp_valid ? COUNT_ONE : {COUNT_W{1'b0}});
      egr_buffered <= egr_buffered + (pbf_rsp_valid ? COUNT_ONE : {COUNT_W{1'b0}}) -
          (egr_pop ? COUNT_ONE : {COUNT_W{1'b0}});
    end
  end

  genvar n;
  generate
    for (n = 0; n < CELL_BUFFER; n = n + 1) begin : g_buf
      always @(posedge clk) begin
        if (pbf_rsp_valid && egr_wr_ptr == n[BUF_W-1:0]) begin
          egr_buf_data[n*PBF_CELL_W+:PBF_CELL_W] <= pbf_rsp_data;
          egr_buf_meta[n*META_W+:META_W] <= egr_meta;
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Output beats

  reg [511:0] egr_beat_data;

  always @* begin
    egr_beat_data = egr_head_data[0+:PBF_BEAT_W];
    for (i = 1; i < 4; i = i + 1) begin
      if (egr_beat == i[1:0]) begin
        egr_beat_data = egr_head_data[i*PBF_BEAT_W+:PBF_BEAT_W];
      end
    end
  end

  // Bytes of the last beat, 1 to 64
  wire [ 6:0] egr_tail_bytes = egr_beat_left[6:0];
  wire [63:0] egr_tail_keep = ~({64{1'b1}} << egr_tail_bytes);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axis_tvalid <= 1'b0;
      m_axis_tlast  <= 1'b0;
      m_axis_tkeep  <= 64'd0;
    end else if (egr_out_load) begin
      m_axis_tvalid <= egr_beat_go;
      m_axis_tlast  <= egr_beat_go && egr_frame_end;
      m_axis_tkeep  <= !egr_beat_go ? 64'd0 : (egr_frame_end ? egr_tail_keep : {64{1'b1}});
    end
  end

  always @(posedge clk) begin
    if (egr_beat_go) begin
      m_axis_tdata <= egr_beat_data;
    end
  end

  mw_fifo #(
      .WIDTH(REL_W),
      .DEPTH(2),
      .CNT_W(2)
  ) u_sent (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(egr_beat_go && egr_frame_end),
      .wr_ready(egr_sent_ready),
      .wr_data (egr_head_release),
      .rd_valid(egr_sent_valid),
      .rd_ready(egr_sent_take),
      .rd_data (egr_sent),
      .count   (egr_sent_count)
  );

  // ---------------------------------------------------------------------------
  // Free port, sent frames first. A choice offered and not taken is held.

  reg  egr_hold;
  reg  egr_hold_drop;
  wire egr_pick_drop = egr_hold ? egr_hold_drop : !egr_sent_valid;
  wire egr_free_fire = free_valid && free_ready;
  assign egr_sent_take = egr_free_fire && !egr_pick_drop;

  assign drop_ready = egr_free_fire && egr_pick_drop;
  assign free_valid = egr_sent_valid || drop_valid;
  assign free_head = egr_pick_drop ? drop_handle : egr_sent[REL_W-1-:HANDLE_W];
  assign free_cells = egr_pick_drop ? drop_cells : egr_sent[TAG_W+:CELLS_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egr_hold <= 1'b0;
      egr_hold_drop <= 1'b0;
    end else begin
      egr_hold <= free_valid && !free_ready;
      egr_hold_drop <= egr_pick_drop;
    end
  end

  assign free_tag = egr_pick_drop ? drop_tag : egr_sent[TAG_W-1:0];

  // Occupancies are not needed beyond the ready flags
  /* verilator lint_off UNUSEDSIGNAL */
  wire egr_unused = &{1'b0, egr_meta_ready, egr_meta_count, egr_sent_count, egr_meta_valid};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
