// Checker of the control registers: AXI4-Lite slave rules, pulses, time base

module mw_csr_chk (
    input logic clk,
    input logic rst_n,

    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic [31:0] s_axil_rdata,
    input logic [ 1:0] s_axil_rresp,
    input logic        tbl_valid,
    input logic        flow_start,
    input logic [ 1:0] irq_ack,
    input logic [15:0] tick,
    input logic [63:0] time_now,
    input logic [ 7:0] epoch,

    // Internal: held address and data, read in flight
    input logic csr_aw_full,
    input logic csr_w_full,
    input logic csr_rd_pend,
    input logic csr_rd_wait,

    // Internal: swap state
    input logic        csr_swap_pending_q,
    input logic [16:0] csr_flight_0,
    input logic [16:0] csr_flight_1,
    input logic [16:0] csr_flight_old,
    input logic        swap_irq_next
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Nothing accepted or offered in reset
  a_reset_quiet :
  assert property (disable iff (1'b0) !rst_n |->
      !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid &&
      !tbl_valid && !flow_start && irq_ack == 2'd0);

  // Responses held until taken
  a_b_hold :
  assert property (s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp));
  a_r_hold :
  assert property (s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      {s_axil_rdata, s_axil_rresp}
  ));
  a_resp_okay :
  assert property ((s_axil_bvalid |-> s_axil_bresp == 2'b00) and
                   (s_axil_rvalid |-> s_axil_rresp == 2'b00));

  // One write and one read at a time
  a_one_write :
  assert property (s_axil_bvalid |-> !csr_aw_full && !csr_w_full && !s_axil_awready &&
                   !s_axil_wready);
  a_one_read :
  assert property ((csr_rd_pend || csr_rd_wait || s_axil_rvalid) |-> !s_axil_arready);
  a_b_after_write :
  assert property (s_axil_bvalid && !$past(s_axil_bvalid) |-> $past(csr_aw_full && csr_w_full));
  a_r_after_read :
  assert property (s_axil_rvalid && !$past(s_axil_rvalid) |-> $past(csr_rd_wait));
  a_read_stages :
  assert property (csr_rd_pend |=> csr_rd_wait);

  // Command pulses last one cycle and come with the write response
  a_tbl_pulse :
  assert property (tbl_valid |=> !tbl_valid);
  a_tbl_with_b :
  assert property (tbl_valid |-> s_axil_bvalid);
  a_flow_start_pulse :
  assert property (flow_start |=> !flow_start);
  a_irq_ack_pulse :
  assert property (irq_ack != 2'd0 |=> irq_ack == 2'd0);

  // Time base
  a_time_step :
  assert property ($past(rst_n) |-> time_now == $past(time_now) + 64'd1);
  a_tick_step :
  assert property ($past(rst_n) |-> tick == $past(tick) || tick == $past(tick) + 16'd1);
  // Epoch flips only with a swap taken while none drains
  a_epoch_step :
  assert property ($past(rst_n) |-> epoch == $past(epoch) || epoch == $past(epoch) + 8'd1);
  a_epoch_flip :
  assert property ($past(
      rst_n
  ) && epoch != $past(
      epoch
  ) |-> csr_swap_pending_q && !$past(
      csr_swap_pending_q
  ));
  a_drain_empty :
  assert property ($past(rst_n) && $fell(csr_swap_pending_q) |-> $past(csr_flight_old == 17'd0));
  a_flight_no_wrap :
  assert property (csr_flight_0 != 17'h1FFFF && csr_flight_1 != 17'h1FFFF);
  a_idle_no_old :
  assert property (!csr_swap_pending_q && $past(!csr_swap_pending_q) |-> csr_flight_old == 17'd0);

  c_swap_refused_window :
  cover property (csr_swap_pending_q && csr_flight_old > 17'd4);
  c_swap_irq :
  cover property (swap_irq_next);

  c_write_read_together :
  cover property (s_axil_bvalid && s_axil_rvalid);
  c_aw_before_w :
  cover property (csr_aw_full && !csr_w_full);
  c_w_before_aw :
  cover property (csr_w_full && !csr_aw_full);

endmodule

bind mw_csr mw_csr_chk u_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_axil_awvalid    (s_axil_awvalid),
    .s_axil_awready    (s_axil_awready),
    .s_axil_wvalid     (s_axil_wvalid),
    .s_axil_wready     (s_axil_wready),
    .s_axil_bvalid     (s_axil_bvalid),
    .s_axil_bready     (s_axil_bready),
    .s_axil_bresp      (s_axil_bresp),
    .s_axil_arvalid    (s_axil_arvalid),
    .s_axil_arready    (s_axil_arready),
    .s_axil_rvalid     (s_axil_rvalid),
    .s_axil_rready     (s_axil_rready),
    .s_axil_rdata      (s_axil_rdata),
    .s_axil_rresp      (s_axil_rresp),
    .tbl_valid         (tbl_valid),
    .flow_start        (flow_start),
    .irq_ack           (irq_ack),
    .tick              (tick),
    .time_now          (time_now),
    .epoch             (epoch),
    .csr_aw_full       (csr_aw_full),
    .csr_w_full        (csr_w_full),
    .csr_rd_pend       (csr_rd_pend),
    .csr_rd_wait       (csr_rd_wait),
    .csr_swap_pending_q(csr_swap_pending_q),
    .csr_flight_0      (csr_flight_0),
    .csr_flight_1      (csr_flight_1),
    .csr_flight_old    (csr_flight_old),
    .swap_irq_next     (swap_irq_next)
);
