// Aging engine: the bucket cursor and the visit budget of each tick
//
// Each change of the tick gives AGING_RATE visits, and the cursor walks the configured
// directory one bucket per visit. A bucket that a handler holds or waits for is skipped until
// the next pass, because a hot bucket can stay busy for many ticks and would stop the walk.
// Visits run on miss handlers, at most VISITS at a time, because one visit lasts a few DRAM
// reads and the rate needs several of them in flight.
module mw_flw_age (
    clk,
    rst_n,
    running,
    tick,
    aging_rate,
    buckets_log2,
    visit_req,
    visit_bucket,
    visit_take,
    visit_skip,
    visit_done
);
  parameter integer VISITS = 8;
  parameter integer BKT_W = 22;

  localparam integer BKT_LIMIT = BKT_W - 1;
  localparam [4:0] BKT_MAX = BKT_LIMIT[4:0];
  localparam integer V_W = $clog2(VISITS + 1);
  localparam [V_W-1:0] V_ONE = 1;
  localparam [V_W-1:0] V_LIMIT = VISITS[V_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire running;
  input wire [15:0] tick;
  input wire [15:0] aging_rate;
  input wire [4:0] buckets_log2;
  output wire visit_req;
  output reg [BKT_W-1:0] visit_bucket;
  input wire visit_take;
  input wire visit_skip;
  input wire visit_done;

  reg [15:0] last_tick;
  reg [15:0] budget;
  reg [V_W-1:0] visits;

  wire [4:0] bucket_bits = (buckets_log2 > BKT_MAX) ? BKT_MAX : buckets_log2;
  wire [BKT_W-1:0] bucket_mask = ~({BKT_W{1'b1}} << bucket_bits);

  assign visit_req = running && (aging_rate != 16'd0) && (budget != 16'd0) && (visits != V_LIMIT);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_tick <= 16'd0;
      budget <= 16'd0;
      visits <= {V_W{1'b0}};
      visit_bucket <= {BKT_W{1'b0}};
    end else begin
      last_tick <= tick;

      // A visit budget left over from the last tick is dropped
      if (!running || (aging_rate == 16'd0)) begin
        budget <= 16'd0;
      end else if (tick != last_tick) begin
        budget <= aging_rate;
      end else if (visit_take || visit_skip) begin
        budget <= budget - 16'd1;
      end

      if (visit_take || visit_skip) begin
        visit_bucket <= (visit_bucket + {{(BKT_W - 1) {1'b0}}, 1'b1}) & bucket_mask;
      end

      visits <= visits + (visit_take ? V_ONE : {V_W{1'b0}}) - (visit_done ? V_ONE : {V_W{1'b0}});
    end
  end

endmodule
