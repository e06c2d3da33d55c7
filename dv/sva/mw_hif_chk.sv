// Checker of the host rings: AXI4 master rules, ring indices, interrupts, mirror copies

module mw_hif_chk #(
    parameter int WRITES_MAX = 256,
    parameter int WRITES_W   = 5
) (
    input logic clk,
    input logic rst_n,

    input logic         al_valid,
    input logic         al_ready,
    input logic [ 63:0] m_axi_awaddr,
    input logic [  7:0] m_axi_awlen,
    input logic [  2:0] m_axi_awsize,
    input logic [  1:0] m_axi_awburst,
    input logic [  3:0] m_axi_awid,
    input logic         m_axi_awvalid,
    input logic         m_axi_awready,
    input logic [255:0] m_axi_wdata,
    input logic [ 31:0] m_axi_wstrb,
    input logic         m_axi_wlast,
    input logic         m_axi_wvalid,
    input logic         m_axi_wready,
    input logic         m_axi_bvalid,
    input logic         m_axi_bready,
    input logic [ 63:0] m_axi_araddr,
    input logic [  7:0] m_axi_arlen,
    input logic [  2:0] m_axi_arsize,
    input logic [  1:0] m_axi_arburst,
    input logic         m_axi_arvalid,
    input logic         m_axi_arready,
    input logic         m_axi_rvalid,
    input logic         m_axi_rready,
    input logic         mir_valid,
    input logic         mir_ready,
    input logic         mir_done,
    input logic         pbf_req_valid,
    input logic [ 15:0] mirror_prod,
    input logic [ 15:0] alert_cons,
    input logic [  1:0] irq_enable_next,
    input logic         swap_irq_next,
    input logic [ 15:0] alert_prod,
    input logic [  1:0] irq_status,
    input logic         irq,
    input logic [  6:0] evt,

    // Internal: slot decision and moderation
    input logic                hif_issue,
    input logic                hif_drop,
    input logic                hif_full,
    input logic [        15:0] hif_issue_index,
    input logic [WRITES_W-1:0] hif_writes_open,
    input logic [        16:0] hif_size,
    input logic [        15:0] hif_irq_pending,
    input logic                hif_b_done,
    input logic                hif_mir_b_done,
    input logic [WRITES_W-1:0] hif_kind_count,
    input logic                mir_reading,
    input logic [         1:0] mir_cells_inflight,
    input logic [         1:0] mir_cells_held,
    input logic                mir_drop_take,
    input logic                mir_completion_burst,
    input logic                mir_data_done,
    input logic                mir_desc_valid,
    input logic                mir_desc_ready,

    // Internal: descriptor store
    input logic [15:0] mirror_post,
    input logic [16:0] mirror_size,
    input logic [15:0] mirror_taken,
    input logic        fetch_issue,
    input logic [ 3:0] fetch_burst,
    input logic [15:0] fetch_index,
    input logic [15:0] fetch_written,
    input logic        fetch_r_good,
    input logic [ 6:0] fetch_open,
    input logic [ 6:0] beats_open,
    input logic [ 6:0] store_count
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic [WRITES_W:0] aw_open;
  logic [WRITES_W:0] w_open;
  logic              aw_take;
  logic              w_last_take;
  logic              b_take;

  assign aw_take = m_axi_awvalid && m_axi_awready;
  assign w_last_take = m_axi_wvalid && m_axi_wready && m_axi_wlast;
  assign b_take = m_axi_bvalid && m_axi_bready;

  // Bursts sent and not yet answered, per channel
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_open <= '0;
      w_open  <= '0;
    end else begin
      aw_open <= aw_open + (WRITES_W + 1)'(aw_take) - (WRITES_W + 1)'(b_take);
      w_open  <= w_open + (WRITES_W + 1)'(w_last_take) - (WRITES_W + 1)'(b_take);
    end
  end

  // Nothing accepted or offered in reset
  a_reset_quiet :
  assert property (disable iff (1'b0) !rst_n |->
      !al_ready && !mir_ready && !mir_done && !pbf_req_valid && !m_axi_awvalid && !m_axi_wvalid &&
      !m_axi_arvalid && !m_axi_bready && !m_axi_rready && !irq);

  // AXI master rules
  a_aw_hold :
  assert property (m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(m_axi_awaddr));
  a_w_hold :
  assert property (m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wlast}
  ));
  a_aw_form :
  assert property (m_axi_awvalid |-> m_axi_awlen <= 8'd7 && m_axi_awsize == 3'd5 &&
                   m_axi_awburst == 2'd1 && m_axi_awid == 4'd0 && m_axi_awaddr[4:0] == 5'd0 &&
                   13'(m_axi_awaddr[11:0]) + {m_axi_awlen[7:0], 5'd0} + 13'd32 <= 13'h1000);
  a_w_strobes :
  assert property (m_axi_wvalid |-> m_axi_wstrb != '0 &&
                   (m_axi_wstrb & (m_axi_wstrb + 32'd1)) == '0 && (m_axi_wlast || m_axi_wstrb == '1));
  a_ar_form :
  assert property (m_axi_arvalid |-> m_axi_arlen <= 8'd7 && m_axi_arsize == 3'd5 &&
                   m_axi_arburst == 2'd1 && m_axi_araddr[4:0] == 5'd0 &&
                   13'(m_axi_araddr[11:0]) + {m_axi_arlen[7:0], 5'd0} + 13'd32 <= 13'h1000);
  a_ar_hold :
  assert property (m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {m_axi_araddr, m_axi_arlen}
  ));

  // Descriptor reads: only slots below max(MIRROR_POST, taken), judged when the AR is first
  // presented. Beats still wanted come ahead of discarded ones.
  logic [15:0] post_ahead;
  logic [15:0] read_limit;
  logic [15:0] desc_unread;
  logic [ 6:0] good_open;

  assign post_ahead = mirror_post - mirror_taken;
  assign read_limit = (post_ahead != 16'd0 && 17'(post_ahead) <= mirror_size) ? mirror_post :
      mirror_taken;
  assign desc_unread = read_limit - fetch_index;
  assign good_open = 7'(fetch_index - fetch_written);

  a_ar_posted :
  assert property (fetch_issue |-> 17'(desc_unread) <= mirror_size &&
                   desc_unread >= 16'(fetch_burst) && fetch_burst != 4'd0);
  a_ar_clean :
  assert property (fetch_issue |-> beats_open == good_open);
  a_r_expected :
  assert property (m_axi_rvalid && m_axi_rready |-> beats_open != '0);
  a_store_bound :
  assert property (fetch_open <= 7'd64);
  a_store_count :
  assert property (7'(store_count + good_open) == fetch_open && beats_open >= good_open);
  a_store_pop :
  assert property (mir_desc_ready |-> mir_desc_valid);

  // The host answers only bursts it has been sent
  a_b_expected :
  assert property (m_axi_bvalid |-> aw_open != '0 && w_open != '0 && hif_kind_count != '0);

  // Ring indices: in-flight writes are the gap between slots given and ALERT_PROD
  a_open_bound :
  assert property (hif_writes_open <= WRITES_W'(WRITES_MAX));
  a_open_gap :
  assert property (hif_issue_index - alert_prod == 16'(hif_writes_open));
  a_issue_not_full :
  assert property (hif_issue |-> !hif_full && 17'(16'(hif_issue_index - alert_cons)) < hif_size);
  a_drop_only_full :
  assert property (hif_drop |-> hif_full && !hif_issue);
  a_prod_step :
  assert property (alert_prod != $past(alert_prod) |-> alert_prod == $past(alert_prod) + 16'd1);
  a_evt_written :
  assert property (evt[0] == $past(hif_b_done));
  a_evt_mirror :
  assert property (evt[2] == $past(hif_mir_b_done));
  a_mirror_prod_step :
  assert property (mirror_prod != $past(mirror_prod) |-> mirror_prod == $past(mirror_prod) + 16'd1);

  // Mirror copies: mir_done in request order, at most two cells ahead
  logic [3:0] mir_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) mir_open <= 4'd0;
    else mir_open <= mir_open + 4'(mir_valid && mir_ready) - 4'(mir_done);
  end

  a_mir_open :
  assert property (mir_open <= 4'd8);
  a_mir_done_open :
  assert property (mir_done |-> mir_open != 4'd0);
  a_mir_cells :
  assert property (3'(mir_cells_inflight) + 3'(mir_cells_held) <= 3'd2);
  a_mir_reads_in_copy :
  assert property (pbf_req_valid |-> mir_reading);
  a_mir_completion_last :
  assert property (mir_completion_burst |-> mir_data_done);
  a_evt_dropped :
  assert property (evt[1] == $past(hif_drop));

  // Interrupt, with IRQ_ENABLE and the enabled drain interrupt of this cycle
  // taken from the next values of mw_csr
  logic [1:0] enable_now;
  logic       swap_now;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_now <= 2'd0;
      swap_now   <= 1'b0;
    end else begin
      enable_now <= irq_enable_next;
      swap_now   <= swap_irq_next;
    end
  end

  a_irq_line :
  assert property (irq == (|(irq_status & enable_now) || swap_now));
  a_irq_rise_pending :
  assert property ($rose(irq_status[0]) |-> $past(hif_irq_pending != 16'd0));

  c_queue_full :
  cover property (al_valid && !al_ready);
  c_drop :
  cover property (hif_drop);
  c_many_open :
  cover property (hif_writes_open >= WRITES_W'(3));
  c_irq :
  cover property ($rose(irq_status[0]));
  c_mirror_irq :
  cover property ($rose(irq_status[1]));
  a_evt_mirror_drop :
  assert property (evt[3] == $past(mir_drop_take, 2));
  c_store_full :
  cover property (fetch_open == 7'd64);
  c_beat_discarded :
  cover property (m_axi_rvalid && m_axi_rready && !fetch_r_good);
  c_held_discarded :
  cover property (fetch_written != $past(
      fetch_written
  ) && fetch_written != $past(
      fetch_written
  ) + 16'd1);
  c_taken_ahead_read :
  cover property (fetch_issue && 16'(mirror_taken - mirror_post) != 16'd0 &&
                  16'(mirror_taken - mirror_post) <= 16'd64);
  c_read_burst :
  cover property (m_axi_arvalid && m_axi_arready && m_axi_arlen == 8'd7);
  c_copies_overlap :
  cover property (mir_reading && mir_open >= 4'd2);
  c_descriptor_error :
  cover property (evt[4]);
  c_truncated :
  cover property (evt[5]);
  c_write_error :
  cover property (evt[6]);
  c_mirror_waits :
  cover property (mir_valid && !mir_ready);

endmodule

bind mw_hif mw_hif_chk #(
    .WRITES_MAX(WRITES_MAX),
    .WRITES_W  (WRITES_W)
) u_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .al_valid            (al_valid),
    .al_ready            (al_ready),
    .m_axi_awaddr        (m_axi_awaddr),
    .m_axi_awlen         (m_axi_awlen),
    .m_axi_awsize        (m_axi_awsize),
    .m_axi_awburst       (m_axi_awburst),
    .m_axi_awid          (m_axi_awid),
    .m_axi_awvalid       (m_axi_awvalid),
    .m_axi_awready       (m_axi_awready),
    .m_axi_wdata         (m_axi_wdata),
    .m_axi_wstrb         (m_axi_wstrb),
    .m_axi_wlast         (m_axi_wlast),
    .m_axi_wvalid        (m_axi_wvalid),
    .m_axi_wready        (m_axi_wready),
    .m_axi_bvalid        (m_axi_bvalid),
    .m_axi_bready        (m_axi_bready),
    .m_axi_araddr        (m_axi_araddr),
    .m_axi_arlen         (m_axi_arlen),
    .m_axi_arsize        (m_axi_arsize),
    .m_axi_arburst       (m_axi_arburst),
    .m_axi_arvalid       (m_axi_arvalid),
    .m_axi_arready       (m_axi_arready),
    .m_axi_rvalid        (m_axi_rvalid),
    .m_axi_rready        (m_axi_rready),
    .mir_valid           (mir_valid),
    .mir_ready           (mir_ready),
    .mir_done            (mir_done),
    .pbf_req_valid       (pbf_req_valid),
    .mirror_prod         (mirror_prod),
    .alert_cons          (alert_cons),
    .irq_enable_next     (irq_enable_next),
    .swap_irq_next       (swap_irq_next),
    .alert_prod          (alert_prod),
    .irq_status          (irq_status),
    .irq                 (irq),
    .evt                 (evt),
    .hif_issue           (hif_issue),
    .hif_drop            (hif_drop),
    .hif_full            (hif_full),
    .hif_issue_index     (hif_issue_index),
    .hif_writes_open     (hif_writes_open),
    .hif_size            (hif_size),
    .hif_irq_pending     (u_alert_irq.mod_pending),
    .hif_b_done          (hif_b_done),
    .hif_mir_b_done      (hif_mir_b_done),
    .hif_kind_count      (hif_kind_count),
    .mir_reading         (u_mirror.mir_rd_state),
    .mir_cells_inflight  (u_mirror.mir_cells_inflight),
    .mir_cells_held      (u_mirror.mir_cells_held),
    .mir_drop_take       (u_mirror.mir_take && !u_mirror.mir_posted),
    .mir_completion_burst(u_mirror.mir_wr_completion_burst),
    .mir_data_done       (u_mirror.mir_wr_data_done),
    .mir_desc_valid      (u_mirror.desc_valid),
    .mir_desc_ready      (u_mirror.desc_ready),
    .mirror_post         (mirror_post),
    .mirror_size         (u_fetch.fetch_size),
    .mirror_taken        (u_mirror.mir_taken),
    .fetch_issue         (u_fetch.fetch_issue),
    .fetch_burst         (u_fetch.fetch_burst),
    .fetch_index         (u_fetch.fetch_index),
    .fetch_written       (u_fetch.fetch_written),
    .fetch_r_good        (u_fetch.fetch_r_good),
    .fetch_open          (u_fetch.fetch_open),
    .beats_open          (u_fetch.beats_open),
    .store_count         (u_fetch.fetch_held)
);
