// Slot RAM with forwarding of writes that land after the read
//
// A unit keeps its slice of every cache slot here. Read data appears in the
// cycle after rd_en and stays valid until the next read. A write to the
// address being read, in the cycle of the read or any cycle after it, is
// forwarded to rd_data, so back-to-back records of one slot need no bubble.
module mw_slot_ram #(
    parameter integer WIDTH  = 32,
    parameter integer DEPTH  = 1024,
    parameter integer ADDR_W = 10
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data
);

  wire [WIDTH-1:0] slot_ram_data;

  mw_ram_1r1w #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(slot_ram_data),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data)
  );

  // Address of the last read
  reg [ADDR_W-1:0] slot_rd_addr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_rd_addr_q <= {ADDR_W{1'b0}};
    end else if (rd_en) begin
      slot_rd_addr_q <= rd_addr;
    end
  end

  // Newest write to the read address since the read
  wire slot_hit_new = rd_en && wr_en && (wr_addr == rd_addr);
  wire slot_hit_held = !rd_en && wr_en && (wr_addr == slot_rd_addr_q);
  reg slot_fwd_valid;
  reg [WIDTH-1:0] slot_fwd_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_fwd_valid <= 1'b0;
    end else if (rd_en) begin
      slot_fwd_valid <= slot_hit_new;
    end else if (slot_hit_held) begin
      slot_fwd_valid <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (slot_hit_new || slot_hit_held) begin
      slot_fwd_data <= wr_data;
    end
  end

  // A write in this cycle is the newest of all
  assign rd_data = (wr_en && (wr_addr == slot_rd_addr_q)) ? wr_data :
      (slot_fwd_valid ? slot_fwd_data : slot_ram_data);

endmodule
