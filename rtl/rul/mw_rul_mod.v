// Positional modifier check of one rule
//
// A rule with modifiers stays in s4 while we walk its contents in order. The first cycle turns
// the eight RUL_MOD entries into signed bounds, then each content takes one cycle to form its
// bounds against every occurrence and one more to keep the occurrences that some choice for
// the earlier contents can reach. The rule passes when every content keeps at least one.
// Relative bounds are serial compares on 32-bit end offsets, so they hold across the wrap.
module mw_rul_mod (
    clk,
    rst_n,
    check_valid,
    move,
    mod_data,
    hits,
    ends,
    past,
    count,
    done,
    pass
);
  `include "mw_tbl.vh"

  localparam integer OCC = 33;
  localparam integer END_W = 32;
  localparam integer SUM_W = 34;
  localparam integer SLOTS = RR_CONTENTS_N;

  input wire clk;
  input wire rst_n;

  // s4 holds a check of a rule with modifiers, and moves on
  input wire check_valid;
  input wire move;

  input wire [SLOTS*RM_W-1:0] mod_data;
  input wire [SLOTS*OCC-1:0] hits;
  input wire [OCC*END_W-1:0] ends;
  input wire past;
  input wire [3:0] count;

  output wire done;
  output wire pass;

  integer m;
  integer n;
  integer a;
  integer b;

  reg [3:0] step;
  wire [3:0] step_last = count + 4'd2;
  assign done = check_valid && (step == step_last);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step <= 4'd0;
    end else if (move) begin
      step <= 4'd0;
    end else if (check_valid && !done) begin
      step <= step + 4'd1;
    end
  end

  // Bounds per content, from the modifier entries
  reg [SLOTS-1:0] flag_offset;
  reg [SLOTS-1:0] flag_depth;
  reg [SLOTS-1:0] flag_distance;
  reg [SLOTS-1:0] flag_within;
  reg signed [SUM_W-1:0] bound_start[0:SLOTS-1];
  reg signed [SUM_W-1:0] bound_depth[0:SLOTS-1];
  reg signed [SUM_W-1:0] bound_distance[0:SLOTS-1];
  reg signed [SUM_W-1:0] bound_within[0:SLOTS-1];

  // Content 0 counts distance and within from offset -1, so they become bounds on E itself
  genvar g;
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_const
      wire [RM_W-1:0] entry = mod_data[g*RM_W+:RM_W];
      wire signed [SUM_W-1:0] offset = {
        {(SUM_W - RM_FIELD_W) {1'b0}}, entry[RM_OFFSET_LSB+:RM_FIELD_W]
      };
      wire signed [SUM_W-1:0] depth = {
        {(SUM_W - RM_FIELD_W) {1'b0}}, entry[RM_DEPTH_LSB+:RM_FIELD_W]
      };
      wire signed [SUM_W-1:0] distance = {
        {(SUM_W - RM_FIELD_W) {1'b0}}, entry[RM_DISTANCE_LSB+:RM_FIELD_W]
      };
      wire signed [SUM_W-1:0] window = {
        {(SUM_W - RM_FIELD_W) {1'b0}}, entry[RM_WITHIN_LSB+:RM_FIELD_W]
      };
      wire signed [SUM_W-1:0] length = {
        {(SUM_W - RM_LENGTH_W) {1'b0}}, entry[RM_LENGTH_LSB+:RM_LENGTH_W]
      };
      wire signed [SUM_W-1:0] depth_base = entry[RM_FLAG_OFFSET] ? offset : {SUM_W{1'b0}};
      wire signed [SUM_W-1:0] first_adjust = (g == 0) ? 1 : 0;

      always @(posedge clk) begin
        if (check_valid && (step == 4'd0)) begin
          flag_offset[g] <= entry[RM_FLAG_OFFSET];
          flag_depth[g] <= entry[RM_FLAG_DEPTH];
          flag_distance[g] <= entry[RM_FLAG_DISTANCE];
          flag_within[g] <= entry[RM_FLAG_WITHIN];
          bound_start[g] <= offset + length - 1;
          bound_depth[g] <= depth_base + depth - 1;
          bound_distance[g] <= distance + length - first_adjust;
          bound_within[g] <= window - first_adjust;
        end
      end
    end
  endgenerate

  // Content j's bounds in step j + 1: absolute tests, and for a relative content the window
  // of previous end offsets each occurrence accepts
  wire bound_step = check_valid && (step >= 4'd1) && (step <= count);
  wire [2:0] bs = step[2:0] - 3'd1;

  reg [OCC-1:0] abs_ok;
  reg [END_W-1:0] prev_max[0:OCC-1];
  reg [END_W-1:0] prev_min[0:OCC-1];
  reg rel;
  reg rel_distance;
  reg rel_within;

  reg signed [SUM_W-1:0] end_off;
  reg [OCC-1:0] abs_next;

  // Past 4 GiB no test against the stream start passes
  wire abs_bound = flag_offset[bs] || flag_depth[bs] ||
      ((bs == 3'd0) && (flag_distance[0] || flag_within[0]));
  wire abs_block = past && abs_bound;

  always @* begin
    end_off = {SUM_W{1'b0}};
    for (a = 0; a < OCC; a = a + 1) begin
      end_off = {{(SUM_W - END_W) {1'b0}}, ends[a*END_W+:END_W]};
      abs_next[a] = (!flag_offset[bs] || (end_off >= bound_start[bs])) &&
          (!flag_depth[bs] || (end_off <= bound_depth[bs]));
      if (bs == 3'd0) begin
        abs_next[a] = abs_next[a] && (!flag_distance[0] || (end_off >= bound_distance[0])) &&
            (!flag_within[0] || (end_off <= bound_within[0]));
      end
      abs_next[a] = abs_next[a] && !abs_block;
    end
  end

  always @(posedge clk) begin
    if (bound_step) begin
      abs_ok <= abs_next;
      for (b = 0; b < OCC; b = b + 1) begin
        prev_max[b] <= ends[b*END_W+:END_W] - bound_distance[bs][END_W-1:0];
        prev_min[b] <= ends[b*END_W+:END_W] - bound_within[bs][END_W-1:0];
      end
      rel <= (bs != 3'd0) && (flag_distance[bs] || flag_within[bs]);
      rel_distance <= flag_distance[bs];
      rel_within <= flag_within[bs];
    end
  end

  // Content j's occurrences in step j + 2
  wire [2:0] reach_slot = step[2:0] - 3'd2;
  wire reach_step = check_valid && (step >= 4'd2) && (step <= count + 4'd1);

  reg [OCC-1:0] reach;
  reg all_reached;
  reg [OCC-1:0] reach_next;
  reg [OCC-1:0] slot_hits;
  reg [OCC-1:0] linked;
  reg [END_W-1:0] prev_end;
  reg [END_W-1:0] distance_gap;
  reg [END_W-1:0] within_gap;

  // An occurrence is linked when a reachable occurrence of the previous content lies in its
  // window. Each bound is a subtract mod 2^32 whose bit 31 is the sign.
  always @* begin
    slot_hits = hits[reach_slot*OCC+:OCC];
    linked = {OCC{1'b0}};
    prev_end = {END_W{1'b0}};
    distance_gap = {END_W{1'b0}};
    within_gap = {END_W{1'b0}};
    for (n = 0; n < OCC; n = n + 1) begin
      for (m = 0; m < OCC; m = m + 1) begin
        prev_end = ends[m*END_W+:END_W];
        distance_gap = prev_max[n] - prev_end;
        within_gap = prev_end - prev_min[n];
        if (reach[m] && (!rel_distance || !distance_gap[END_W-1]) &&
            (!rel_within || !within_gap[END_W-1])) begin
          linked[n] = 1'b1;
        end
      end
    end
    reach_next = slot_hits & abs_ok & (rel ? linked : {OCC{1'b1}});
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reach <= {OCC{1'b0}};
      all_reached <= 1'b0;
    end else if (check_valid && (step == 4'd0)) begin
      all_reached <= 1'b1;
    end else if (reach_step) begin
      reach <= reach_next;
      all_reached <= all_reached && (reach_next != {OCC{1'b0}});
    end
  end

  assign pass = all_reached;

endmodule
