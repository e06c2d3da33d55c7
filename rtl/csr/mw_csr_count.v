// Event counters, 64 bits each, with one selected counter on the read port
//
// Every counter adds its event bit each cycle, so every unit may raise its
// events every cycle and none is lost. The event bits are registered first to
// keep the long top-level wires out of the increment path. A clear zeroes
// every counter, and an event registered in the cycle of the clear is lost
// with the old value.
module mw_csr_count (
    clk,
    rst_n,
    evt,
    clear,
    sel,
    sel_value
);

  `include "mw_csr_map.vh"

  parameter integer COUNTERS = 55;
  localparam integer SEL_W = 6;

  input wire clk;
  input wire rst_n;
  input wire [EVT_W-1:0] evt;
  input wire clear;
  input wire [SEL_W-1:0] sel;
  output reg [63:0] sel_value;

  reg [COUNTERS-1:0] count_evt_s1;
  reg [63:0] count_value[0:COUNTERS-1];

  integer i;

  // Event register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_evt_s1 <= {COUNTERS{1'b0}};
    end else begin
      count_evt_s1 <= evt[COUNTERS-1:0];
    end
  end

  // Counters
  genvar n;
  generate
    for (n = 0; n < COUNTERS; n = n + 1) begin : g_count
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_value[n] <= 64'd0;
        end else if (clear) begin
          count_value[n] <= 64'd0;
        end else if (count_evt_s1[n]) begin
          count_value[n] <= count_value[n] + 64'd1;
        end
      end
    end
  endgenerate

  // Read select, reserved indices read 0
  always @(*) begin
    sel_value = 64'd0;
    for (i = 0; i < COUNTERS; i = i + 1) begin
      if (sel == i[SEL_W-1:0]) begin
        sel_value = count_value[i];
      end
    end
  end

  // Reserved event bits are tied off at the top level
  wire count_unused = &{1'b0, evt[EVT_W-1:COUNTERS]};

endmodule
