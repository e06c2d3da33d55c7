// Anchor scanner cell fetcher. It walks the cell chain of each scanned frame,
// requesting a cell only when the bytes we need from it are in the cell RAM, and
// queues the cells that hold scan bytes with the chunk range to take from each.
// A frame that ends before its scan range ends is cut at its END length, and a
// scan with no bytes left gives one empty cell entry so that the packet still
// closes with a last beat.
module mw_anc_fetch (
    clk,
    rst_n,
    desc_valid,
    desc_ready,
    desc_handle,
    desc_start,
    desc_stop,
    end_valid,
    end_len,
    pbf_req_valid,
    pbf_req_ready,
    pbf_req_cell,
    pbf_rsp_valid,
    pbf_rsp_data,
    pbf_rsp_next,
    pbf_cur_handle,
    pbf_cur_bytes,
    pbf_cur_active,
    cell_valid,
    cell_ready,
    cell_data
);
  parameter integer CELL_DEPTH = 4;

  `include "mw_stream.vh"
  `include "mw_mem_if.vh"
  `include "mw_anc_defs.vh"

  input wire clk;
  input wire rst_n;

  // Scan descriptor and END length of the packet at the head
  input wire desc_valid;
  output wire desc_ready;
  input wire [HANDLE_W-1:0] desc_handle;
  input wire [ANC_POS_W-1:0] desc_start;
  input wire [ANC_POS_W-1:0] desc_stop;
  input wire end_valid;
  input wire [LEN_W-1:0] end_len;

  // Packet buffer reads
  output wire pbf_req_valid;
  input wire pbf_req_ready;
  output wire [HANDLE_W-1:0] pbf_req_cell;
  input wire pbf_rsp_valid;
  input wire [PBF_CELL_W-1:0] pbf_rsp_data;
  input wire [HANDLE_W-1:0] pbf_rsp_next;
  input wire [HANDLE_W-1:0] pbf_cur_handle;
  input wire [LEN_W-1:0] pbf_cur_bytes;
  input wire pbf_cur_active;

  // Cells to the aligner
  output wire cell_valid;
  input wire cell_ready;
  output wire [ANC_CELL_ENTRY_W-1:0] cell_data;

  localparam integer COUNT_W = $clog2(CELL_DEPTH + 1);
  localparam [COUNT_W:0] DEPTH_LIMIT = CELL_DEPTH[COUNT_W:0];
  localparam [ANC_CELLNUM_W-1:0] CELLNUM_ONE = 1;
  localparam [5:0] CHUNK_BYTES = 6'd32;

  reg [ANC_CELLNUM_W-1:0] fet_cell_num;
  reg [HANDLE_W-1:0] fet_ptr;
  reg fet_ptr_valid;
  reg fet_final_done;
  reg [LEN_W-1:0] fet_seen_bytes;
  reg fet_done_seen;
  reg [LEN_W-1:0] fet_done_len;

  wire [COUNT_W-1:0] meta_count;
  wire [COUNT_W-1:0] cell_count;
  wire meta_rd_valid;
  wire [ANC_META_W-1:0] meta_rd_data;
  wire meta_wr_ready;
  wire cell_wr_ready;

  // Frame length: from the END, or from the packet buffer once it has written
  // the frame's last cell and cur_bytes holds the frame length. Until then,
  // cur_bytes of our frame tells how much of it is in the cell RAM, and after
  // the next frame starts we keep the last value we saw.
  wire fet_same = (pbf_cur_handle == desc_handle);
  wire fet_match = fet_same && pbf_cur_active;
  wire fet_done_now = fet_same && !pbf_cur_active;
  wire fet_len_known = end_valid || fet_done_now || fet_done_seen;
  wire [LEN_W-1:0] fet_len = end_valid ? end_len : fet_done_now ? pbf_cur_bytes : fet_done_len;
  wire [ANC_POS_W-1:0] fet_len_pos = {{(ANC_POS_W - LEN_W) {1'b0}}, fet_len};
  wire [ANC_POS_W-1:0] fet_avail = fet_match ? {{(ANC_POS_W-LEN_W){1'b0}}, pbf_cur_bytes} :
      fet_len_known ? fet_len_pos : {{(ANC_POS_W-LEN_W){1'b0}}, fet_seen_bytes};

  // Scan range, cut at the frame length once it is known
  wire [ANC_POS_W-1:0] fet_limit = (fet_len_known && (fet_len_pos < desc_stop)) ? fet_len_pos : desc_stop;
  wire fet_empty = (fet_limit <= desc_start);

  // Current cell and what it holds
  wire [ANC_POS_W-1:0] fet_cell_lo = {{(ANC_POS_W - ANC_CELLNUM_W - 8) {1'b0}}, fet_cell_num, 8'd0};
  wire [ANC_POS_W-1:0] fet_cell_hi = fet_cell_lo + 16'd256;
  wire fet_skip = (fet_cell_hi <= desc_start);
  wire fet_final = (fet_cell_hi >= fet_limit);
  wire fet_first = !fet_skip && (fet_cell_lo <= desc_start);
  wire [7:0] fet_last_pos = fet_limit[7:0] - 8'd1;

  // A cell other than the last is read once it is whole and we know that the
  // frame goes on, because only then is its link to the next cell written.
  // While the frame is still being written, a whole cell is enough.
  wire fet_data_ok = fet_final ? (fet_avail >= fet_limit) :
      ((fet_avail > fet_cell_hi) || (fet_match && (fet_avail >= fet_cell_hi)));
  wire fet_ptr_ok = (fet_cell_num == {ANC_CELLNUM_W{1'b0}}) || fet_ptr_valid;
  wire [HANDLE_W-1:0] fet_cell_ptr = (fet_cell_num == {ANC_CELLNUM_W{1'b0}}) ? desc_handle : fet_ptr;
  wire fet_room = ({1'b0, meta_count} + {1'b0, cell_count}) < DEPTH_LIMIT;

  assign pbf_req_valid = desc_valid && !fet_final_done && !fet_empty && fet_ptr_ok &&
      fet_data_ok && fet_room && meta_wr_ready;
  assign pbf_req_cell = fet_cell_ptr;
  wire fet_req_fire = pbf_req_valid && pbf_req_ready;

  // Empty scan: one cell entry with no bytes, once no read is outstanding
  wire fet_term = desc_valid && !fet_final_done && fet_empty && (meta_count == {COUNT_W{1'b0}}) &&
      cell_wr_ready;

  assign desc_ready = desc_valid && end_valid &&
      (fet_final_done || fet_term || (fet_req_fire && fet_final));

  // Read bookkeeping
  wire [ANC_META_W-1:0] meta_wr_data;
  assign meta_wr_data[ANC_META_SKIP] = fet_skip;
  assign meta_wr_data[ANC_META_FIRST] = fet_first;
  assign meta_wr_data[ANC_META_LAST] = fet_final;
  assign meta_wr_data[ANC_META_CFIRST_LSB+:3] = fet_first ? desc_start[7:5] : 3'd0;
  assign meta_wr_data[ANC_META_CLAST_LSB+:3] = fet_final ? fet_last_pos[7:5] : 3'd7;
  assign meta_wr_data[ANC_META_HI_LSB+:6] = fet_final ? ({1'b0, fet_last_pos[4:0]} + 6'd1) : CHUNK_BYTES;
  assign meta_wr_data[ANC_META_SHIFT_LSB+:5] = desc_start[4:0];

  mw_fifo #(
      .WIDTH(ANC_META_W),
      .DEPTH(CELL_DEPTH),
      .CNT_W(COUNT_W)
  ) u_meta (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(fet_req_fire),
      .wr_ready(meta_wr_ready),
      .wr_data (meta_wr_data),
      .rd_valid(meta_rd_valid),
      .rd_ready(pbf_rsp_valid),
      .rd_data (meta_rd_data),
      .count   (meta_count)
  );

  // Cell queue, fed by responses that hold scan bytes or by an empty entry
  wire [ANC_META_W-1:0] term_meta;
  assign term_meta[ANC_META_SKIP] = 1'b0;
  assign term_meta[ANC_META_FIRST] = 1'b1;
  assign term_meta[ANC_META_LAST] = 1'b1;
  assign term_meta[ANC_META_CFIRST_LSB+:3] = 3'd0;
  assign term_meta[ANC_META_CLAST_LSB+:3] = 3'd0;
  assign term_meta[ANC_META_HI_LSB+:6] = 6'd0;
  assign term_meta[ANC_META_SHIFT_LSB+:5] = desc_start[4:0];

  wire rsp_keep = pbf_rsp_valid && meta_rd_valid && !meta_rd_data[ANC_META_SKIP];
  wire cell_push = rsp_keep || fet_term;
  wire [ANC_CELL_ENTRY_W-1:0] cell_push_data = fet_term ? {term_meta, {PBF_CELL_W{1'b0}}} :
      {meta_rd_data, pbf_rsp_data};

  mw_fifo #(
      .WIDTH(ANC_CELL_ENTRY_W),
      .DEPTH(CELL_DEPTH),
      .CNT_W(COUNT_W)
  ) u_cells (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(cell_push),
      .wr_ready(cell_wr_ready),
      .wr_data (cell_push_data),
      .rd_valid(cell_valid),
      .rd_ready(cell_ready),
      .rd_data (cell_data),
      .count   (cell_count)
  );

  // Walk state of the packet at the head
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fet_cell_num   <= {ANC_CELLNUM_W{1'b0}};
      fet_ptr        <= {HANDLE_W{1'b0}};
      fet_ptr_valid  <= 1'b0;
      fet_final_done <= 1'b0;
      fet_seen_bytes <= {LEN_W{1'b0}};
      fet_done_seen  <= 1'b0;
      fet_done_len   <= {LEN_W{1'b0}};
    end else if (desc_ready) begin
      fet_cell_num   <= {ANC_CELLNUM_W{1'b0}};
      fet_ptr_valid  <= 1'b0;
      fet_final_done <= 1'b0;
      fet_seen_bytes <= {LEN_W{1'b0}};
      fet_done_seen  <= 1'b0;
    end else begin
      if (fet_match) begin
        fet_seen_bytes <= pbf_cur_bytes;
      end
      if (desc_valid && fet_done_now) begin
        fet_done_seen <= 1'b1;
        fet_done_len  <= pbf_cur_bytes;
      end
      if (fet_req_fire) begin
        fet_cell_num   <= fet_cell_num + CELLNUM_ONE;
        fet_ptr_valid  <= 1'b0;
        fet_final_done <= fet_final;
      end
      if (fet_term) begin
        fet_final_done <= 1'b1;
      end
      if (pbf_rsp_valid && !meta_rd_data[ANC_META_LAST]) begin
        fet_ptr       <= pbf_rsp_next;
        fet_ptr_valid <= 1'b1;
      end
    end
  end

endmodule
