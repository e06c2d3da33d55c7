// mw_prs test wrapper
module mw_prs_tb #(
    parameter int FIFO_BYTES   = 16384,
    parameter int PARK_ENTRIES = 64
) (
    input logic clk,
    // The checkers also sample the reset in disable iff.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input  logic [511:0] s_axis_tdata,
    input  logic [ 63:0] s_axis_tkeep,
    input  logic         s_axis_tlast,
    input  logic         s_axis_tuser,
    input  logic         s_axis_tvalid,
    output logic         s_axis_tready,

    input  logic         rij_valid,
    output logic         rij_ready,
    input  logic [511:0] rij_data,
    input  logic [ 63:0] rij_keep,
    input  logic         rij_last,
    input  logic         rij_lost,
    input  logic         rij_kept,
    input  logic [  7:0] rij_epoch,

    output logic        rsv_valid,
    input  logic        rsv_ready,
    output logic [ 5:0] rsv_cells,
    output logic        rsv_reinj,
    input  logic [11:0] rsv_handle,

    output logic         wr_valid,
    input  logic         wr_ready,
    output logic [511:0] wr_data,
    output logic         wr_last,
    output logic [  6:0] wr_bytes,

    input logic park_credit,
    input logic pbf_mac_room,

    output logic          dn_valid,
    input  logic          dn_ready,
    output logic [   2:0] dn_type,
    output logic [  12:0] dn_slot,
    output logic [  23:0] dn_flow,
    output logic [   7:0] dn_tag,
    output logic [1023:0] dn_data,

    input  logic       init_done,
    input  logic [7:0] epoch,
    output logic       stamp,
    output logic [7:0] evt
);

  mw_prs #(
      .FIFO_BYTES  (FIFO_BYTES),
      .PARK_ENTRIES(PARK_ENTRIES)
  ) u_prs (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tuser (s_axis_tuser),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .rij_valid    (rij_valid),
      .rij_ready    (rij_ready),
      .rij_data     (rij_data),
      .rij_keep     (rij_keep),
      .rij_last     (rij_last),
      .rij_lost     (rij_lost),
      .rij_kept     (rij_kept),
      .rij_epoch    (rij_epoch),
      .rsv_valid    (rsv_valid),
      .rsv_ready    (rsv_ready),
      .rsv_cells    (rsv_cells),
      .rsv_reinj    (rsv_reinj),
      .rsv_handle   (rsv_handle),
      .wr_valid     (wr_valid),
      .wr_ready     (wr_ready),
      .wr_data      (wr_data),
      .wr_last      (wr_last),
      .wr_bytes     (wr_bytes),
      .park_credit  (park_credit),
      .pbf_mac_room (pbf_mac_room),
      .dn_valid     (dn_valid),
      .dn_ready     (dn_ready),
      .dn_type      (dn_type),
      .dn_slot      (dn_slot),
      .dn_flow      (dn_flow),
      .dn_tag       (dn_tag),
      .dn_data      (dn_data),
      .init_done    (init_done),
      .epoch        (epoch),
      .stamp        (stamp),
      .evt          (evt)
  );

endmodule
