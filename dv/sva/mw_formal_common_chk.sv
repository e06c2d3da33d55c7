// Formal properties of the common FIFOs and the round-robin arbiter, as concurrent SVA

// One file holds the checkers of all common blocks.
/* verilator lint_off DECLFILENAME */

// Nothing lost, duplicated or reordered. The checker follows one entry at a time, the next
// one pushed after the last has left, and checks it reaches the head behind exactly the
// entries that were ahead of it.
module mw_formal_fifo_chk #(
    parameter int DEPTH = 4,
    parameter int CNT_W = 3,
    parameter int WIDTH = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             wr_valid,
    input logic             wr_ready,
    input logic [WIDTH-1:0] wr_data,
    input logic             rd_valid,
    input logic             rd_ready,
    input logic [WIDTH-1:0] rd_data,
    input logic [CNT_W-1:0] count
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic push;
  logic pop;
  logic [CNT_W:0] fill;
  logic tracking;
  logic [WIDTH-1:0] tracked;
  logic [CNT_W:0] ahead;

  assign push = wr_valid && wr_ready;
  assign pop  = rd_valid && rd_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill <= '0;
      tracking <= 1'b0;
      tracked <= '0;
      ahead <= '0;
    end else begin
      fill <= fill + (CNT_W + 1)'(push) - (CNT_W + 1)'(pop);
      if (tracking) begin
        if (pop) begin
          if (ahead == '0) tracking <= 1'b0;
          else ahead <= ahead - 1'b1;
        end
      end else if (push) begin
        tracking <= 1'b1;
        tracked <= wr_data;
        ahead <= fill - (CNT_W + 1)'(pop);
      end
    end
  end

  a_fml_fill :
  assert property ({1'b0, count} == fill && fill <= (CNT_W + 1)'(DEPTH));
  a_fml_full :
  assert property (fill == (CNT_W + 1)'(DEPTH) |-> !wr_ready);
  a_fml_head_valid :
  assert property (rd_valid == (fill != '0));
  a_fml_ahead :
  assert property (tracking |-> ahead < fill);
  a_fml_order :
  assert property (tracking && ahead == '0 |-> rd_data == tracked);

endmodule

// One-hot grant to a requester, and no request passed over N times
module mw_formal_arb_chk #(
    parameter int N = 4
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] req,
    input logic         advance,
    input logic [N-1:0] grant
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  localparam int PassedW = $clog2(N) + 2;

  logic [PassedW-1:0] passed[N];

  for (genvar i = 0; i < N; i++) begin : g_req
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        passed[i] <= '0;
      end else if (!req[i] || (advance && grant[i])) begin
        passed[i] <= '0;
      end else if (advance && grant != '0) begin
        passed[i] <= passed[i] + 1'b1;
      end
    end

    a_fml_no_starve :
    assert property (passed[i] < PassedW'(N));
  end

  a_fml_onehot :
  assert property ($onehot0(grant));
  a_fml_granted_req :
  assert property ((grant & ~req) == '0);
  a_fml_work_conserving :
  assert property (req != '0 |-> grant != '0);

endmodule

bind mw_fifo mw_formal_fifo_chk #(
    .DEPTH(DEPTH),
    .CNT_W(CNT_W),
    .WIDTH(WIDTH)
) u_formal_fifo_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .wr_valid(wr_valid),
    .wr_ready(wr_ready),
    .wr_data (wr_data),
    .rd_valid(rd_valid),
    .rd_ready(rd_ready),
    .rd_data (rd_data),
    .count   (count)
);

bind mw_fifo_ram mw_formal_fifo_chk #(
    .DEPTH(DEPTH),
    .CNT_W(CNT_W),
    .WIDTH(WIDTH)
) u_formal_fifo_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .wr_valid(wr_valid),
    .wr_ready(wr_ready),
    .wr_data (wr_data),
    .rd_valid(rd_valid),
    .rd_ready(rd_ready),
    .rd_data (rd_data),
    .count   (count)
);

bind mw_arb_rr mw_formal_arb_chk #(
    .N(N)
) u_formal_arb_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .req    (req),
    .advance(advance),
    .grant  (grant)
);
