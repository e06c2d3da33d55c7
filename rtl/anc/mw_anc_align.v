// Anchor scanner realignment. Cells are cut into 32-byte chunks, and each beat
// takes bytes from two neighbouring chunks so that beat byte 0 is the next scan
// byte. The shift is the scan start modulo 32 and holds for the whole packet.
// Every beat but the last of a packet carries 32 bytes.
module mw_anc_align (
    clk,
    rst_n,
    cell_valid,
    cell_ready,
    cell_data,
    beat_valid,
    beat_ready,
    beat_data
);
  parameter integer BEAT_DEPTH = 4;

  `include "mw_stream.vh"
  `include "mw_anc_defs.vh"

  input wire clk;
  input wire rst_n;

  // Cells from the fetcher
  input wire cell_valid;
  output wire cell_ready;
  input wire [ANC_CELL_ENTRY_W-1:0] cell_data;

  // Beats to the sequencer
  output wire beat_valid;
  input wire beat_ready;
  output wire [ANC_BEAT_W-1:0] beat_data;

  localparam integer COUNT_W = $clog2(BEAT_DEPTH + 1);
  localparam [5:0] FULL_CHUNK = 6'd32;

  reg [2:0] aln_chunk;
  reg aln_started;
  reg aln_prev_valid;
  reg aln_pend_final;
  reg [255:0] aln_prev;
  reg [5:0] aln_prev_hi;
  reg [4:0] aln_shift;

  wire beat_wr_ready;
  wire [COUNT_W-1:0] beat_count_unused;

  // Chunk at the head of the cell queue
  wire [ANC_META_W-1:0] cell_meta = cell_data[ANC_CELL_META_LSB+:ANC_META_W];
  wire [2:0] cell_first_chunk = cell_meta[ANC_META_CFIRST_LSB+:3];
  wire [2:0] cell_last_chunk = cell_meta[ANC_META_CLAST_LSB+:3];
  wire [2:0] chk_index = aln_started ? aln_chunk : cell_first_chunk;
  wire chk_end_of_cell = (chk_index == cell_last_chunk);
  wire [255:0] chk_bytes = cell_data[{1'b0, chk_index, 8'd0}+:256];
  wire [5:0] chk_hi = chk_end_of_cell ? cell_meta[ANC_META_HI_LSB+:6] : FULL_CHUNK;
  wire chk_first = cell_meta[ANC_META_FIRST] && !aln_started;
  wire chk_last = cell_meta[ANC_META_LAST] && chk_end_of_cell;
  wire [4:0] chk_shift = chk_first ? cell_meta[ANC_META_SHIFT_LSB+:5] : aln_shift;

  // The chunk after it, when it is in the same cell
  wire [2:0] nxt_index = chk_index + 3'd1;
  wire nxt_end_of_cell = (nxt_index == cell_last_chunk);
  wire [255:0] nxt_bytes = cell_data[{1'b0, nxt_index, 8'd0}+:256];
  wire [5:0] nxt_hi = nxt_end_of_cell ? cell_meta[ANC_META_HI_LSB+:6] : FULL_CHUNK;
  wire nxt_last = cell_meta[ANC_META_LAST] && nxt_end_of_cell;

  // What this cycle does: flush the held final chunk, pass an aligned chunk,
  // take a packet's first chunk alone or with the next one, hold it when the
  // next one is in the next cell, or join the held chunk with the next one
  wire do_final = aln_pend_final;
  wire do_shift = !aln_pend_final && cell_valid && (chk_shift != 5'd0);
  wire do_direct = !aln_pend_final && cell_valid && (chk_shift == 5'd0);
  wire do_single = do_shift && !aln_prev_valid && chk_last;
  wire do_pair = do_shift && !aln_prev_valid && !chk_last && !chk_end_of_cell;
  wire do_hold = do_shift && !aln_prev_valid && !chk_last && chk_end_of_cell;
  wire do_join = do_shift && aln_prev_valid;

  wire beat_push = beat_wr_ready && (do_final || do_direct || do_single || do_pair || do_join);
  wire chk_take = beat_wr_ready && (do_direct || do_single || do_pair || do_hold || do_join);
  assign cell_ready = chk_take && (do_pair ? nxt_end_of_cell : chk_end_of_cell);

  // Upper chunk of a joined beat
  wire [255:0] join_bytes = do_pair ? nxt_bytes : chk_bytes;
  wire [5:0] join_hi = do_pair ? nxt_hi : chk_hi;
  wire join_last = do_pair ? nxt_last : chk_last;

  // Byte shifter over two chunks
  wire [255:0] shf_low = (do_single || do_direct || do_pair) ? chk_bytes : aln_prev;
  wire [511:0] shf_pair = {join_bytes, shf_low};
  wire [4:0] chk_shift_used = do_final ? aln_shift : chk_shift;
  reg [255:0] shf_out;
  integer i;
  always @(*) begin
    for (i = 0; i < 32; i = i + 1) begin
      shf_out[8*i+:8] = shf_pair[{i[5:0]+{1'b0, chk_shift_used}, 3'd0}+:8];
    end
  end

  // Byte counts
  wire [5:0] shift_ext = {1'b0, chk_shift_used};
  wire [5:0] join_high = (join_hi < shift_ext) ? join_hi : shift_ext;
  wire join_more = join_last && (join_hi > shift_ext);
  reg [5:0] beat_count;
  reg beat_last;
  always @(*) begin
    beat_count = 6'd0;
    beat_last  = 1'b0;
    if (do_final) begin
      beat_count = aln_prev_hi - shift_ext;
      beat_last  = 1'b1;
    end else if (do_direct) begin
      beat_count = chk_hi;
      beat_last  = chk_last;
    end else if (do_single) begin
      beat_count = (chk_hi > shift_ext) ? (chk_hi - shift_ext) : 6'd0;
      beat_last  = 1'b1;
    end else if (do_pair || do_join) begin
      beat_count = (FULL_CHUNK - shift_ext) + join_high;
      beat_last  = join_last && !join_more;
    end
  end

  wire [ANC_BEAT_W-1:0] beat_push_data;
  assign beat_push_data[ANC_BEAT_BYTES_LSB+:256] = shf_out[255:0];
  assign beat_push_data[ANC_BEAT_COUNT_LSB+:6] = beat_count;
  assign beat_push_data[ANC_BEAT_LAST_LSB] = beat_last;

  mw_fifo #(
      .WIDTH(ANC_BEAT_W),
      .DEPTH(BEAT_DEPTH),
      .CNT_W(COUNT_W)
  ) u_beats (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(beat_push),
      .wr_ready(beat_wr_ready),
      .wr_data (beat_push_data),
      .rd_valid(beat_valid),
      .rd_ready(beat_ready),
      .rd_data (beat_data),
      .count   (beat_count_unused)
  );

  // Chunk cursor
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aln_chunk   <= 3'd0;
      aln_started <= 1'b0;
    end else if (chk_take) begin
      aln_chunk   <= do_pair ? (chk_index + 3'd2) : nxt_index;
      aln_started <= do_pair ? !nxt_end_of_cell : !chk_end_of_cell;
    end
  end

  // Held chunk
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aln_prev_valid <= 1'b0;
      aln_pend_final <= 1'b0;
      aln_shift      <= 5'd0;
    end else if (beat_wr_ready) begin
      if (do_final) begin
        aln_prev_valid <= 1'b0;
        aln_pend_final <= 1'b0;
      end else if (do_hold) begin
        aln_prev_valid <= 1'b1;
      end else if (do_pair || do_join) begin
        aln_prev_valid <= !join_last || join_more;
        aln_pend_final <= join_more;
      end
      if (chk_take && chk_first) begin
        aln_shift <= chk_shift;
      end
    end
  end

  always @(posedge clk) begin
    if (chk_take) begin
      aln_prev    <= join_bytes;
      aln_prev_hi <= join_hi;
    end
  end

endmodule
