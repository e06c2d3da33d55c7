// Event counters, 64 bits each, with one selected counter on the read port
//
// Each counter is a 32-bit low half that adds its event bit every cycle and a
// 32-bit high half that adds the registered carry out of the low half one
// cycle later, so no add is wider than 32 bits. The value of a counter is
// therefore {high + carry, low} at every cycle, and the read port samples all
// three of the selected counter together and does that add in its second
// cycle. The event bits are registered first to keep the long top-level wires
// out of the increment path.
module mw_csr_count (
    clk,
    rst_n,
    evt,
    clear,
    sel,
    sel_value
);

  `include "mw_csr_map.vh"

  parameter integer COUNTERS = 104;
  localparam integer SEL_W = 7;

  input wire clk;
  input wire rst_n;
  input wire [EVT_W-1:0] evt;
  input wire clear;
  input wire [SEL_W-1:0] sel;
  output wire [63:0] sel_value;

  reg [COUNTERS-1:0] count_evt_s1;
  reg [31:0] count_low[0:COUNTERS-1];
  reg [31:0] count_high[0:COUNTERS-1];
  reg [COUNTERS-1:0] count_carry;

  // Event register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_evt_s1 <= {COUNTERS{1'b0}};
    end else begin
      count_evt_s1 <= evt[COUNTERS-1:0];
    end
  end

  // Low half, registered carry, high half
  genvar n;
  generate
    for (n = 0; n < COUNTERS; n = n + 1) begin : g_count
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_low[n]   <= 32'd0;
          count_carry[n] <= 1'b0;
          count_high[n]  <= 32'd0;
        end else if (clear) begin
          count_low[n]   <= 32'd0;
          count_carry[n] <= 1'b0;
          count_high[n]  <= 32'd0;
        end else begin
          count_low[n]   <= count_low[n] + {31'd0, count_evt_s1[n]};
          count_carry[n] <= count_evt_s1[n] && (&count_low[n]);
          count_high[n]  <= count_high[n] + {31'd0, count_carry[n]};
        end
      end
    end
  endgenerate

  // Read select, one-hot and-or; reserved indices read 0
  reg [31:0] count_sel_low;
  reg [31:0] count_sel_high;
  reg count_sel_carry;

  integer i;

  always @(*) begin
    count_sel_low   = 32'd0;
    count_sel_high  = 32'd0;
    count_sel_carry = 1'b0;
    for (i = 0; i < COUNTERS; i = i + 1) begin
      if (sel == i[SEL_W-1:0]) begin
        count_sel_low   = count_sel_low | count_low[i];
        count_sel_high  = count_sel_high | count_high[i];
        count_sel_carry = count_sel_carry | count_carry[i];
      end
    end
  end

  // Read sample, then the pending carry joins the high half
  reg [31:0] count_read_low_s1;
  reg [31:0] count_read_high_s1;
  reg count_read_carry_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_read_low_s1   <= 32'd0;
      count_read_high_s1  <= 32'd0;
      count_read_carry_s1 <= 1'b0;
    end else begin
      count_read_low_s1   <= count_sel_low;
      count_read_high_s1  <= count_sel_high;
      count_read_carry_s1 <= count_sel_carry;
    end
  end

  assign sel_value = {count_read_high_s1 + {31'd0, count_read_carry_s1}, count_read_low_s1};

  // Reserved event bits are tied off at the top level
  wire count_unused = &{1'b0, evt[EVT_W-1:COUNTERS]};

endmodule
