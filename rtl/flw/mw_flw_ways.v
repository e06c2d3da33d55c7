// Way state of one cache set: key compare, handlers on ways, LRU victim and row update
module mw_flw_ways (
    compare_row,
    compare_key,
    compare_hit,
    row,
    hit,
    handler_active,
    handler_gen,
    handler_attached,
    handler_slot,
    row_slot,
    way_busy,
    alloc_handler,
    key,
    insert,
    invalidate,
    invalid_way,
    attach,
    way_occupied,
    way_pending,
    way_handlers,
    is_hit,
    hit_way,
    victim_found,
    victim_way,
    victim_evict,
    victim_key,
    new_row
);
  parameter integer HANDLERS = 64;
  parameter integer HID_W = 6;
  parameter integer GEN_W = 4;

  `include "mw_stream.vh"

  localparam integer H = HANDLERS;
  localparam integer H_W = (HANDLERS > 1) ? $clog2(HANDLERS) : 1;

  // Set row: four ways of valid, key, handler and handler generation, then the LRU order
  localparam integer WAY_VALID = 0;
  localparam integer WAY_KEY = 1;
  localparam integer WAY_HID = WAY_KEY + KEY_W;
  localparam integer WAY_GEN = WAY_HID + HID_W;
  localparam integer WAY_W = WAY_GEN + GEN_W;
  localparam integer ROW_LRU = 4 * WAY_W;
  localparam integer ROW_W = ROW_LRU + 6;

  // Key compare of stage 1
  input wire [ROW_W-1:0] compare_row;
  input wire [KEY_W-1:0] compare_key;
  output reg [3:0] compare_hit;

  // Row of stage 2
  input wire [ROW_W-1:0] row;
  input wire [3:0] hit;
  input wire [H-1:0] handler_active;
  input wire [H*GEN_W-1:0] handler_gen;
  input wire [H-1:0] handler_attached;
  input wire [H*REC_SLOT_W-1:0] handler_slot;
  input wire [REC_SLOT_W-1:0] row_slot;
  input wire [3:0] way_busy;
  input wire [H_W-1:0] alloc_handler;
  input wire [KEY_W-1:0] key;
  input wire insert;
  input wire invalidate;
  input wire [1:0] invalid_way;
  input wire attach;
  output wire [3:0] way_occupied;
  output reg [3:0] way_pending;
  output wire [4*H_W-1:0] way_handlers;
  output wire is_hit;
  output wire [1:0] hit_way;
  output wire victim_found;
  output wire [1:0] victim_way;
  output wire victim_evict;
  output wire [KEY_W-1:0] victim_key;
  output reg [ROW_W-1:0] new_row;

  integer i1;
  always @* begin
    for (i1 = 0; i1 < 4; i1 = i1 + 1) begin
      compare_hit[i1] = compare_row[i1*WAY_W+WAY_VALID] &&
          (compare_row[i1*WAY_W+WAY_KEY+:KEY_W] == compare_key);
    end
  end

  // Ways with a handler still attached. A way keeps naming its handler after that handler is
  // freed, and the 4-bit generation comes round again after 16 frees, so the handler must
  // also hold this way as its slot. Every handler that takes a slot writes that way's row.
  reg [3:0] way_valid;
  assign way_occupied = way_valid;
  reg [H_W-1:0] way_handler[0:3];
  reg [REC_SLOT_W-1:0] way_slot[0:3];

  genvar g;
  generate
    for (g = 0; g < 4; g = g + 1) begin : g_handlers
      assign way_handlers[g*H_W+:H_W] = way_handler[g];
    end
  endgenerate

  integer i2;
  always @* begin
    for (i2 = 0; i2 < 4; i2 = i2 + 1) begin
      way_valid[i2] = row[i2*WAY_W+WAY_VALID];
      way_handler[i2] = row[i2*WAY_W+WAY_HID+:H_W];
      way_slot[i2] = row_slot | i2[REC_SLOT_W-1:0];
      way_pending[i2] = way_valid[i2] && handler_active[way_handler[i2]] &&
          (handler_gen[way_handler[i2]*GEN_W+:GEN_W] == row[i2*WAY_W+WAY_GEN+:GEN_W]) &&
          handler_attached[way_handler[i2]] &&
          (handler_slot[way_handler[i2]*REC_SLOT_W+:REC_SLOT_W] == way_slot[i2]);
    end
  end

  wire [5:0] order = row[ROW_LRU+:6];

  mw_ffs #(
      .N    (4),
      .IDX_W(2)
  ) u_hit_ffs (
      .vec  (hit),
      .found(is_hit),
      .index(hit_way)
  );

  // Victim: a free way first, else the least recently used way without a pending fill and
  // without STARTs in flight to mw_tro
  wire [3:0] way_free = ~way_valid;
  wire [3:0] way_eligible = way_valid & ~way_pending & ~way_busy;
  wire any_free;
  wire [1:0] first_free;
  reg [3:0] lru_oldest;

  mw_ffs #(
      .N    (4),
      .IDX_W(2)
  ) u_free_way_ffs (
      .vec  (way_free),
      .found(any_free),
      .index(first_free)
  );

  // lru bit k is set when the lower way of pair k was used after the higher one
  function automatic newer;
    input [5:0] lru;
    input [1:0] a;
    input [1:0] b;
    reg [2:0] k;
    begin
      case ({
        a, b
      })
        4'b0001, 4'b0100: k = 3'd0;
        4'b0010, 4'b1000: k = 3'd1;
        4'b0011, 4'b1100: k = 3'd2;
        4'b0110, 4'b1001: k = 3'd3;
        4'b0111, 4'b1101: k = 3'd4;
        default: k = 3'd5;
      endcase
      newer = (a < b) ? lru[k] : !lru[k];
    end
  endfunction

  function automatic [5:0] touch;
    input [5:0] lru;
    input [1:0] w;
    begin
      touch = lru;
      case (w)
        2'd0: begin
          touch[0] = 1'b1;
          touch[1] = 1'b1;
          touch[2] = 1'b1;
        end
        2'd1: begin
          touch[0] = 1'b0;
          touch[3] = 1'b1;
          touch[4] = 1'b1;
        end
        2'd2: begin
          touch[1] = 1'b0;
          touch[3] = 1'b0;
          touch[5] = 1'b1;
        end
        default: begin
          touch[2] = 1'b0;
          touch[4] = 1'b0;
          touch[5] = 1'b0;
        end
      endcase
    end
  endfunction

  integer i3;
  integer j3;
  always @* begin
    for (i3 = 0; i3 < 4; i3 = i3 + 1) begin
      lru_oldest[i3] = way_eligible[i3];
      for (j3 = 0; j3 < 4; j3 = j3 + 1) begin
        if ((j3 != i3) && way_eligible[j3] && !newer(order, j3[1:0], i3[1:0])) begin
          lru_oldest[i3] = 1'b0;
        end
      end
    end
  end

  wire any_eligible;
  wire [1:0] oldest_way;

  mw_ffs #(
      .N    (4),
      .IDX_W(2)
  ) u_oldest_ffs (
      .vec  (lru_oldest),
      .found(any_eligible),
      .index(oldest_way)
  );

  assign victim_found = any_free || any_eligible;
  assign victim_way   = any_free ? first_free : oldest_way;
  assign victim_evict = !any_free;
  assign victim_key   = row[victim_way*WAY_W+WAY_KEY+:KEY_W];

  // Set row update
  always @* begin
    new_row = row;
    if (invalidate) begin
      new_row[invalid_way*WAY_W+WAY_VALID] = 1'b0;
    end else if (attach) begin
      new_row[invalid_way*WAY_W+WAY_HID+:HID_W] = {HID_W{1'b0}};
      new_row[invalid_way*WAY_W+WAY_HID+:H_W]   = alloc_handler;
      new_row[invalid_way*WAY_W+WAY_GEN+:GEN_W] = handler_gen[alloc_handler*GEN_W+:GEN_W];
    end else if (insert) begin
      new_row[victim_way*WAY_W+WAY_VALID] = 1'b1;
      new_row[victim_way*WAY_W+WAY_KEY+:KEY_W] = key;
      new_row[victim_way*WAY_W+WAY_HID+:HID_W] = {HID_W{1'b0}};
      new_row[victim_way*WAY_W+WAY_HID+:H_W] = alloc_handler;
      new_row[victim_way*WAY_W+WAY_GEN+:GEN_W] = handler_gen[alloc_handler*GEN_W+:GEN_W];
      new_row[ROW_LRU+:6] = touch(order, victim_way);
    end else begin
      new_row[ROW_LRU+:6] = touch(order, hit_way);
    end
  end

endmodule
