// Rule results of one packet, gathered over its checks and cleared at its END
module mw_rul_result (
    clk,
    rst_n,
    move,
    packet_end,
    match,
    match_rule,
    match_act,
    valid,
    verdict,
    rule,
    alert,
    alert_rule,
    mirror
);
  `include "mw_stream.vh"

  input wire clk;
  input wire rst_n;
  input wire move;
  input wire packet_end;
  input wire match;
  input wire [RULE_ID_W-1:0] match_rule;
  input wire [ACT_W-1:0] match_act;

  // Results including this cycle's match
  output reg valid;
  output reg [1:0] verdict;
  output reg [RULE_ID_W-1:0] rule;
  output reg alert;
  output reg [RULE_ID_W-1:0] alert_rule;
  output reg mirror;

  reg acc_valid;
  reg [1:0] acc_verdict;
  reg [RULE_ID_W-1:0] acc_rule;
  reg acc_alert;
  reg [RULE_ID_W-1:0] acc_alert_rule;
  reg acc_mirror;

  // Verdict code 3 ranks as pass
  wire [1:0] match_verdict = (match_act[1:0] == 2'd3) ? VERDICT_PASS : match_act[1:0];

  always @* begin
    valid = acc_valid || match;
    verdict = acc_verdict;
    rule = acc_rule;
    alert = acc_alert;
    alert_rule = acc_alert_rule;
    mirror = acc_mirror;
    if (match) begin
      if (match_verdict > acc_verdict) begin
        verdict = match_verdict;
      end
      if (!acc_valid || (match_rule < acc_rule)) begin
        rule = match_rule;
      end
      if (match_act[ACT_ALERT_BIT] && (!acc_alert || (match_rule < acc_alert_rule))) begin
        alert = 1'b1;
        alert_rule = match_rule;
      end
      mirror = acc_mirror || match_act[ACT_MIRROR_BIT];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_valid <= 1'b0;
      acc_verdict <= VERDICT_PASS;
      acc_rule <= {RULE_ID_W{1'b0}};
      acc_alert <= 1'b0;
      acc_alert_rule <= {RULE_ID_W{1'b0}};
      acc_mirror <= 1'b0;
    end else if (move) begin
      if (packet_end) begin
        acc_valid <= 1'b0;
        acc_verdict <= VERDICT_PASS;
        acc_rule <= {RULE_ID_W{1'b0}};
        acc_alert <= 1'b0;
        acc_alert_rule <= {RULE_ID_W{1'b0}};
        acc_mirror <= 1'b0;
      end else begin
        acc_valid <= valid;
        acc_verdict <= verdict;
        acc_rule <= rule;
        acc_alert <= alert;
        acc_alert_rule <= alert_rule;
        acc_mirror <= mirror;
      end
    end
  end

endmodule
