// Interrupt moderation of one host ring
//
// The status bit is raised when the entries written since the last clear
// reach the count, or when the timer runs out after the first of them. A
// write completed in the cycle of the clear counts toward the next interrupt.
module mw_hif_moderate (
    clk,
    rst_n,
    written,
    irq_count,
    irq_timer,
    ack,
    status,
    status_next
);

  localparam integer TIMER_W = 24;
  localparam integer TIMER_UNIT_LOG2 = 8;

  input wire clk;
  input wire rst_n;
  input wire written;
  input wire [15:0] irq_count;
  input wire [15:0] irq_timer;
  input wire ack;
  output reg status;
  output wire status_next;

  reg [15:0] mod_pending;
  reg [TIMER_W-1:0] mod_elapsed;

  wire mod_waiting = (mod_pending != 16'd0);
  wire mod_count_hit = mod_waiting && (mod_pending >= irq_count);
  wire mod_timer_hit = mod_waiting && (irq_timer != 16'd0) &&
      (mod_elapsed[TIMER_W-1:TIMER_UNIT_LOG2] >= irq_timer);

  // The clear wins over a hit in the same cycle
  assign status_next = !ack && (status || mod_count_hit || mod_timer_hit);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mod_pending <= 16'd0;
      mod_elapsed <= {TIMER_W{1'b0}};
      status <= 1'b0;
    end else begin
      if (ack) begin
        mod_pending <= {15'd0, written};
      end else if (written && mod_pending != 16'hFFFF) begin
        mod_pending <= mod_pending + 16'd1;
      end

      if (ack || !mod_waiting) begin
        mod_elapsed <= {TIMER_W{1'b0}};
      end else if (mod_elapsed != {TIMER_W{1'b1}}) begin
        mod_elapsed <= mod_elapsed + 1'b1;
      end

      status <= status_next;
    end
  end

endmodule
