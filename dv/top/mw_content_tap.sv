// Content-event tap on the mw_ver to mw_rul link, bound into mw_top
module mw_content_tap (
    input logic          clk,
    input logic          rst_n,
    input logic          valid,
    input logic          ready,
    input logic          ctl_valid,
    input logic [   2:0] rec_type,
    input logic [  12:0] slot,
    input logic [  23:0] flow,
    input logic [   7:0] tag,
    input logic [1023:0] data,
    input logic          lane_valid,
    input logic [  45:0] lane
);

  import "DPI-C" function void mw_tap_transfer(
    input int unsigned ctl_valid,
    input int unsigned rec_type,
    input int unsigned slot,
    input int unsigned flow,
    input int unsigned tag,
    input bit [1023:0] data,
    input int unsigned lane_valid,
    input longint unsigned lane,
    input longint unsigned cycle
  );

  // cycles since reset, so the harness can time events on the link
  logic [63:0] cycle_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle_count <= 64'd0;
    else cycle_count <= cycle_count + 64'd1;
  end

  always @(posedge clk) begin
    if (rst_n && valid && ready) begin
      mw_tap_transfer({31'd0, ctl_valid}, {29'd0, rec_type}, {19'd0, slot}, {8'd0, flow}, {24'd0, tag},
                      data, {31'd0, lane_valid}, {18'd0, lane}, cycle_count);
    end
  end

endmodule

bind mw_top mw_content_tap u_content_tap (
    .clk       (clk),
    .rst_n     (rst_n),
    .valid     (ver_dn_valid),
    .ready     (rul_up_ready),
    .ctl_valid (ver_dn_ctl_valid),
    .rec_type  (ver_dn_type),
    .slot      (ver_dn_slot),
    .flow      (ver_dn_flow),
    .tag       (ver_dn_tag),
    .data      (ver_dn_data),
    .lane_valid(ver_dn_lane_valid),
    .lane      (ver_dn_lane)
);
