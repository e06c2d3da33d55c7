// Lines of rtl/anc/mw_anc_bloom.v around mutant row 15: the phase counter, the lookup stage
// registers and the hit accumulation. The RAM read (b_all_set), the window mask (h_mask) and
// the output FIFO count are inputs, shared by both sides of the miter.
module frag_gold #(
    parameter integer REPLICAS = 8
) (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          item_valid,
    input  wire [   2:0] out_count,
    input  wire [  95:0] h_mask,
    input  wire [3*REPLICAS-1:0] b_all_set,
    output wire          item_credit,
    output wire          push_valid,
    output wire [  95:0] push_hits
);

  localparam integer ANC_BEAT_BYTES = 32;
  localparam integer ANC_CLASSES = 3;
  localparam integer OUT_DEPTH = 4;
  localparam integer PHASES = ANC_BEAT_BYTES / REPLICAS;
  localparam integer PHASE_W = (PHASES > 1) ? $clog2(PHASES) : 1;
  localparam integer COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam [COUNT_W+1:0] FLIGHT_LIMIT = OUT_DEPTH[COUNT_W+1:0];
  localparam integer PHASE_LAST_N = PHASES - 1;
  localparam [PHASE_W-1:0] PHASE_LAST = PHASE_LAST_N[PHASE_W-1:0];
  localparam [PHASE_W-1:0] PHASE_ONE = 1;

  reg h_valid;
  reg [PHASE_W-1:0] h_phase;
  reg b_valid;
  reg b_last;
  reg [PHASE_W-1:0] b_phase;
  reg [ANC_CLASSES*32-1:0] b_mask;
  reg [ANC_CLASSES*32-1:0] b_acc;
  reg [ANC_CLASSES*32-1:0] b_hits;

  wire h_leave = h_valid && (h_phase == PHASE_LAST);
  wire h_open = !h_valid || h_leave;
  wire [COUNT_W+1:0] in_flight = {2'b00, out_count} + {{(COUNT_W + 1) {1'b0}}, h_valid} +
      {{(COUNT_W + 1) {1'b0}}, b_valid};
  assign item_credit = h_open && (in_flight < FLIGHT_LIMIT);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h_valid <= 1'b0;
      h_phase <= {PHASE_W{1'b0}};
    end else if (h_open) begin
      h_valid <= item_valid;
      h_phase <= {PHASE_W{1'b0}};
    end else begin
      h_phase <= h_phase + PHASE_ONE;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid <= 1'b0;
      b_last  <= 1'b0;
      b_phase <= {PHASE_W{1'b0}};
      b_acc   <= {(ANC_CLASSES * 32) {1'b0}};
    end else begin
      b_valid <= h_valid;
      b_last  <= h_leave;
      b_phase <= h_phase;
      if (b_valid) begin
        b_acc <= b_last ? {(ANC_CLASSES * 32) {1'b0}} : b_hits;
      end
    end
  end

  always @(posedge clk) begin
    if (h_valid) begin
      b_mask <= h_mask;
    end
  end

  genvar gc;
  genvar gp;
  generate
    if (PHASES == 1) begin : g_hits_direct
      always @(*) begin
        b_hits = b_acc | (b_all_set & b_mask);
      end
    end else begin : g_hits_phased
      for (gc = 0; gc < ANC_CLASSES; gc = gc + 1) begin : g_phased_class
        for (gp = 0; gp < 32; gp = gp + 1) begin : g_phased_pos
          localparam integer PHASE = gp / REPLICAS;
          localparam integer REPLICA = gp % REPLICAS;
          always @(*) begin
            b_hits[gc*32+gp] = (b_phase == PHASE[PHASE_W-1:0]) ?
                (b_all_set[gc*REPLICAS+REPLICA] && b_mask[gc*32+gp]) : b_acc[gc*32+gp];
          end
        end
      end
    end
  endgenerate

  // The output FIFO takes data only with its write valid
  assign push_valid = b_valid && b_last;
  assign push_hits  = push_valid ? b_hits : {(ANC_CLASSES * 32) {1'b0}};

endmodule
