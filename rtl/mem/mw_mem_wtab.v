// Outstanding-write table of the DRAM port
//
// Every accepted write holds one entry with its AXI ID and its range of
// 64-byte lines until its B response. Writes of one ID are answered in issue
// order, so each entry keeps its rank among the entries of its ID and the B
// response clears the rank-zero entry. The three read ranges are compared
// against every entry in parallel.
module mw_mem_wtab #(
    parameter integer ENTRIES = 64
) (
    clk,
    rst_n,
    alloc_valid,
    alloc_id,
    alloc_first_line,
    alloc_last_line,
    full,
    release_valid,
    release_id,
    release_found,
    check_first_line,
    check_last_line,
    hazard,
    occupied
);

  `include "mw_mem_if.vh"

  localparam integer LINE_SHIFT = 6;
  localparam integer LINE_W = DRAM_ADDR_W - LINE_SHIFT;
  localparam integer INDEX_W = (ENTRIES > 1) ? $clog2(ENTRIES) : 1;
  localparam integer RANK_W = INDEX_W;
  localparam integer COUNT_W = INDEX_W + 1;
  localparam integer CHECKS = 3;
  localparam [RANK_W-1:0] RANK_ONE = 1;

  input wire clk;
  input wire rst_n;

  input wire alloc_valid;
  input wire [DRAM_ID_W-1:0] alloc_id;
  input wire [LINE_W-1:0] alloc_first_line;
  input wire [LINE_W-1:0] alloc_last_line;
  output wire full;

  input wire release_valid;
  input wire [DRAM_ID_W-1:0] release_id;
  output wire release_found;

  input wire [CHECKS*LINE_W-1:0] check_first_line;
  input wire [CHECKS*LINE_W-1:0] check_last_line;
  output reg [CHECKS-1:0] hazard;
  output reg [COUNT_W-1:0] occupied;

  reg [ENTRIES-1:0] mem_entry_valid;
  reg [DRAM_ID_W-1:0] mem_entry_id[0:ENTRIES-1];
  reg [RANK_W-1:0] mem_entry_rank[0:ENTRIES-1];
  reg [LINE_W-1:0] mem_entry_first[0:ENTRIES-1];
  reg [LINE_W-1:0] mem_entry_last[0:ENTRIES-1];

  wire mem_free_found;
  wire [INDEX_W-1:0] mem_free_index;

  reg [ENTRIES-1:0] mem_release_match;
  reg [ENTRIES-1:0] mem_release_clear;
  reg [ENTRIES-1:0] mem_alloc_same;
  reg [COUNT_W-1:0] mem_alloc_rank;
  integer i;
  integer k;
  integer r;
  integer c;

  // Free entry
  mw_ffs #(
      .N    (ENTRIES),
      .IDX_W(INDEX_W)
  ) u_free (
      .vec  (~mem_entry_valid),
      .found(mem_free_found),
      .index(mem_free_index)
  );

  assign full = !mem_free_found;
  assign release_found = |mem_release_clear;

  // ID matches for release and for the rank of a new entry
  always @* begin
    mem_alloc_rank = {COUNT_W{1'b0}};
    for (i = 0; i < ENTRIES; i = i + 1) begin
      mem_release_match[i] = mem_entry_valid[i] && (mem_entry_id[i] == release_id);
      mem_release_clear[i] = release_valid && mem_release_match[i] &&
          (mem_entry_rank[i] == {RANK_W{1'b0}});
      mem_alloc_same[i] = mem_entry_valid[i] && !mem_release_clear[i] &&
          (mem_entry_id[i] == alloc_id);
      mem_alloc_rank = mem_alloc_rank + {{INDEX_W{1'b0}}, mem_alloc_same[i]};
    end
  end

  // Overlap with any entry
  always @* begin
    for (c = 0; c < CHECKS; c = c + 1) begin
      hazard[c] = 1'b0;
      for (k = 0; k < ENTRIES; k = k + 1) begin
        if (mem_entry_valid[k] &&
            (mem_entry_first[k] <= check_last_line[c*LINE_W+:LINE_W]) &&
            (check_first_line[c*LINE_W+:LINE_W] <= mem_entry_last[k])) begin
          hazard[c] = 1'b1;
        end
      end
    end
  end

  // Valid bits and ranks
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_entry_valid <= {ENTRIES{1'b0}};
      occupied <= {COUNT_W{1'b0}};
      for (r = 0; r < ENTRIES; r = r + 1) begin
        mem_entry_rank[r] <= {RANK_W{1'b0}};
      end
    end else begin
      for (r = 0; r < ENTRIES; r = r + 1) begin
        if (mem_release_clear[r]) begin
          mem_entry_valid[r] <= 1'b0;
        end else if (release_valid && mem_release_match[r]) begin
          mem_entry_rank[r] <= mem_entry_rank[r] - RANK_ONE;
        end
      end
      if (alloc_valid && mem_free_found) begin
        mem_entry_valid[mem_free_index] <= 1'b1;
        mem_entry_rank[mem_free_index]  <= mem_alloc_rank[RANK_W-1:0];
      end
      occupied <= occupied + {{INDEX_W{1'b0}}, (alloc_valid && mem_free_found)} -
          {{INDEX_W{1'b0}}, release_found};
    end
  end

  // Entry fields, qualified by the valid bits
  always @(posedge clk) begin
    if (alloc_valid && mem_free_found) begin
      mem_entry_id[mem_free_index] <= alloc_id;
      mem_entry_first[mem_free_index] <= alloc_first_line;
      mem_entry_last[mem_free_index] <= alloc_last_line;
    end
  end

endmodule
