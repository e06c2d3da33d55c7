// Cover points of the test plan that only a signal inside a unit shows

// The checkers share this file
/* verilator lint_off DECLFILENAME */
// The checkers' disable iff samples rst_n on the clock, while the design resets asynchronously.
/* verilator lint_off SYNCASYNCNET */

// Buckets given back by a handler while a handler of another flow waits for them. There is
// one handler per flow, so this is the hand-over of the flow-cache protocol.
module mw_cover_flw_miss_chk #(
    parameter int H = 64
) (
    input logic         clk,
    input logic         rst_n,
    input logic [H-1:0] active,
    input logic [H-1:0] wait_for   [H],
    input logic [H-1:0] release_now
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic [H-1:0] waited;

  always_comb begin
    waited = '0;
    for (int i = 0; i < H; i++) if (active[i]) waited |= wait_for[i];
  end

  c_handover :
  cover property ((waited & release_now) != '0);

endmodule

bind mw_flw_miss mw_cover_flw_miss_chk #(
    .H(HANDLERS)
) u_mw_cover_flw_miss_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .active     (active),
    .wait_for   (wait_for),
    .release_now(release_now)
);

// Held copies against an in-order or overlapping segment, at the decision of its START
module mw_cover_tro_held_chk (
    input logic clk,
    input logic rst_n,
    input logic decide,
    input logic anomaly,
    input logic cut,
    input logic overtaken
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); c_held_cut :
  cover property (decide && anomaly && cut);
  c_held_overtaken :
  cover property (decide && anomaly && overtaken);

endmodule

bind mw_tro mw_cover_tro_held_chk u_mw_cover_tro_held_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .decide   (tro_fire_s3 && tro_start_s3 && !tro_defer_start),
    .anomaly  (tro_anom),
    .cut      (tro_cut),
    .overtaken(tro_held_overlap)
);

// A candidate offered to a full candidate queue
module mw_cover_ver_queue_chk (
    input logic clk,
    input logic rst_n,
    input logic alloc_valid,
    input logic alloc_ready
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); c_queue_full :
  cover property (alloc_valid && !alloc_ready);

endmodule

bind mw_ver_queue mw_cover_ver_queue_chk u_mw_cover_ver_queue_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .alloc_valid(alloc_valid),
    .alloc_ready(alloc_ready)
);
