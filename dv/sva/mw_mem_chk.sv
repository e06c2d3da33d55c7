// Checkers of the DRAM port and its read queues

// One file holds the checker of mw_mem and that of its read queue.
/* verilator lint_off DECLFILENAME */

module mw_mem_chk #(
    parameter int WRITES_MAX = 64,
    parameter int WRITE_COUNT_W = 7
) (
    input logic clk,
    input logic rst_n,

    input logic         m_axi_arvalid,
    input logic         m_axi_arready,
    input logic [  7:0] m_axi_arid,
    input logic [ 39:0] m_axi_araddr,
    input logic [  7:0] m_axi_arlen,
    input logic [  2:0] m_axi_arsize,
    input logic [  1:0] m_axi_arburst,
    input logic         m_axi_rvalid,
    input logic         m_axi_rready,
    input logic [  7:0] m_axi_rid,
    input logic         m_axi_awvalid,
    input logic         m_axi_awready,
    input logic [  7:0] m_axi_awid,
    input logic [ 39:0] m_axi_awaddr,
    input logic [  7:0] m_axi_awlen,
    input logic [  2:0] m_axi_awsize,
    input logic [  1:0] m_axi_awburst,
    input logic         m_axi_wvalid,
    input logic         m_axi_wready,
    input logic         m_axi_wlast,
    input logic [511:0] m_axi_wdata,
    input logic [ 63:0] m_axi_wstrb,
    input logic         m_axi_bvalid,
    input logic         m_axi_bready,

    // Internal: read issue and write acceptance
    input logic [              2:0] mem_rd_issue,
    input logic [            101:0] mem_head_first_line,
    input logic [            101:0] mem_head_last_line,
    input logic                     mem_wr_accept_any,
    input logic [              7:0] mem_wsel_id,
    input logic [             33:0] mem_wsel_first_line,
    input logic [             33:0] mem_wsel_last_line,
    input logic                     mem_b_valid_s1,
    input logic [              7:0] mem_b_id_s1,
    input logic                     mem_b_found,
    input logic [WRITE_COUNT_W-1:0] mem_writes_open,

    // Client write data against the beat count
    input logic [2:0] mem_wdat_valid,
    input logic [2:0] mem_wdat_ready,
    input logic [2:0] wdat_last,
    input logic       mem_w_last
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  localparam int LineW = 34;
  localparam int Ids = 256;

  // AXI master rules: held until taken, fixed size and burst
  a_ar_hold :
  assert property (m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen}
  ));
  a_aw_hold :
  assert property (m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen}
  ));
  a_w_hold :
  assert property (m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wlast, m_axi_wdata}
  ));
  a_ar_size :
  assert property (m_axi_arvalid |-> m_axi_arsize == 3'd6 && m_axi_arburst == 2'd1);
  a_aw_size :
  assert property (m_axi_awvalid |-> m_axi_awsize == 3'd6 && m_axi_awburst == 2'd1);
  a_w_strobe :
  assert property (m_axi_wvalid |-> m_axi_wstrb == '1);

  // R never stalls and B is always taken
  a_r_ready :
  assert property ($past(rst_n) |-> m_axi_rready && m_axi_bready);

  // R beats only for IDs with reads outstanding
  logic [8:0] read_beats[Ids];
  logic       ar_take;
  logic       r_take;

  assign ar_take = m_axi_arvalid && m_axi_arready;
  assign r_take  = m_axi_rvalid && m_axi_rready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < Ids; i++) read_beats[i] <= '0;
    end else begin
      for (int i = 0; i < Ids; i++) begin
        read_beats[i] <= read_beats[i] +
            ((ar_take && m_axi_arid == 8'(i)) ? 9'(m_axi_arlen) + 9'd1 : 9'd0) -
            ((r_take && m_axi_rid == 8'(i)) ? 9'd1 : 9'd0);
      end
    end
  end

  a_r_expected :
  assert property (r_take |-> read_beats[m_axi_rid] != '0);

  // Own table of writes from acceptance to B, oldest first within an ID
  logic [WRITES_MAX-1:0] write_valid;
  logic [7:0] write_id[WRITES_MAX];
  logic [LineW-1:0] write_first[WRITES_MAX];
  logic [LineW-1:0] write_last[WRITES_MAX];
  logic [31:0] write_seq[WRITES_MAX];
  logic [31:0] next_seq;
  int release_index;
  int free_index;
  int open_count;

  always_comb begin
    release_index = -1;
    free_index = -1;
    open_count = 0;
    for (int i = 0; i < WRITES_MAX; i++) begin
      if (write_valid[i]) open_count++;
      if (!write_valid[i] && free_index < 0) free_index = i;
      if (write_valid[i] && write_id[i] == mem_b_id_s1 &&
          (release_index < 0 || write_seq[i] < write_seq[release_index])) begin
        release_index = i;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid <= '0;
      next_seq <= '0;
    end else begin
      if (mem_b_valid_s1 && release_index >= 0) write_valid[release_index] <= 1'b0;
      if (mem_wr_accept_any && free_index >= 0) begin
        write_valid[free_index] <= 1'b1;
        write_id[free_index] <= mem_wsel_id;
        write_first[free_index] <= mem_wsel_first_line;
        write_last[free_index] <= mem_wsel_last_line;
        write_seq[free_index] <= next_seq;
        next_seq <= next_seq + 1;
      end
    end
  end

  a_b_taken :
  assert property (m_axi_bvalid && m_axi_bready |=> mem_b_valid_s1);
  a_b_known :
  assert property (mem_b_valid_s1 |-> release_index >= 0 && mem_b_found);
  a_table_count :
  assert property (mem_writes_open == WRITE_COUNT_W'(open_count));
  a_table_bound :
  assert property (open_count <= WRITES_MAX);

  // No read leaves for a line with a write in flight
  logic [2:0] read_conflict;

  always_comb begin
    for (int c = 0; c < 3; c++) begin
      read_conflict[c] = 1'b0;
      for (int i = 0; i < WRITES_MAX; i++) begin
        if (write_valid[i] && write_first[i] <= mem_head_last_line[c*LineW+:LineW] &&
            mem_head_first_line[c*LineW+:LineW] <= write_last[i]) begin
          read_conflict[c] = 1'b1;
        end
      end
    end
  end

  a_read_after_write :
  assert property ((mem_rd_issue & read_conflict) == 3'b000);
  a_one_issue :
  assert property ($onehot0(mem_rd_issue));

  // Client last flags agree with the request length
  for (genvar c = 0; c < 3; c++) begin : g_client
    a_wdat_last :
    assert property (mem_wdat_valid[c] && mem_wdat_ready[c] |-> wdat_last[c] == mem_w_last);
  end

endmodule

module mw_mem_rdq_chk #(
    parameter int RBUF_BEATS = 64,
    parameter int CREDIT_W   = 8
) (
    input logic                clk,
    input logic                rst_n,
    input logic                rd_valid,
    input logic [         7:0] rd_len,
    input logic                issue,
    input logic                head_valid,
    input logic [         7:0] head_len,
    input logic [CREDIT_W-1:0] credit
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // A read longer than the receive buffer could never leave
  a_len_fits :
  assert property (rd_valid |-> 32'(rd_len) + 1 <= RBUF_BEATS);

  // Credit never negative and never above the buffer
  a_credit_max :
  assert property (credit <= CREDIT_W'(RBUF_BEATS));
  a_issue_credit :
  assert property (issue |-> head_valid && credit >= CREDIT_W'(head_len) + 1'b1);

endmodule

bind mw_mem mw_mem_chk #(
    .WRITES_MAX   (WRITES_MAX),
    .WRITE_COUNT_W(WRITE_COUNT_W)
) u_mem_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .m_axi_arvalid      (m_axi_arvalid),
    .m_axi_arready      (m_axi_arready),
    .m_axi_arid         (m_axi_arid),
    .m_axi_araddr       (m_axi_araddr),
    .m_axi_arlen        (m_axi_arlen),
    .m_axi_arsize       (m_axi_arsize),
    .m_axi_arburst      (m_axi_arburst),
    .m_axi_rvalid       (m_axi_rvalid),
    .m_axi_rready       (m_axi_rready),
    .m_axi_rid          (m_axi_rid),
    .m_axi_awvalid      (m_axi_awvalid),
    .m_axi_awready      (m_axi_awready),
    .m_axi_awid         (m_axi_awid),
    .m_axi_awaddr       (m_axi_awaddr),
    .m_axi_awlen        (m_axi_awlen),
    .m_axi_awsize       (m_axi_awsize),
    .m_axi_awburst      (m_axi_awburst),
    .m_axi_wvalid       (m_axi_wvalid),
    .m_axi_wready       (m_axi_wready),
    .m_axi_wlast        (m_axi_wlast),
    .m_axi_wdata        (m_axi_wdata),
    .m_axi_wstrb        (m_axi_wstrb),
    .m_axi_bvalid       (m_axi_bvalid),
    .m_axi_bready       (m_axi_bready),
    .mem_rd_issue       (mem_rd_issue),
    .mem_head_first_line(mem_head_first_line),
    .mem_head_last_line (mem_head_last_line),
    .mem_wr_accept_any  (mem_wr_accept_any),
    .mem_wsel_id        (mem_wsel_id),
    .mem_wsel_first_line(mem_wsel_addr[39:6]),
    .mem_wsel_last_line (mem_wsel_last_line),
    .mem_b_valid_s1     (mem_b_valid_s1),
    .mem_b_id_s1        (mem_b_id_s1),
    .mem_b_found        (mem_b_found),
    .mem_writes_open    (mem_writes_open),
    .mem_wdat_valid     (mem_wdat_valid),
    .mem_wdat_ready     (mem_wdat_ready),
    .wdat_last          ({rul_wdat_last, tro_wdat_last, flw_wdat_last}),
    .mem_w_last         (mem_w_last)
);

bind mw_mem_rdq mw_mem_rdq_chk #(
    .RBUF_BEATS(RBUF_BEATS),
    .CREDIT_W  (CREDIT_W)
) u_rdq_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .rd_valid  (rd_valid),
    .rd_len    (rd_len),
    .issue     (issue),
    .head_valid(head_valid),
    .head_len  (head_len),
    .credit    (credit)
);
