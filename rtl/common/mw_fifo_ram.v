// RAM-based first-word-fall-through FIFO with a two-entry output buffer
module mw_fifo_ram #(
    parameter integer WIDTH  = 32,
    parameter integer DEPTH  = 256,
    parameter integer ADDR_W = 8,
    parameter integer CNT_W  = 9
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             wr_valid,
    output wire             wr_ready,
    input  wire [WIDTH-1:0] wr_data,
    output wire             rd_valid,
    input  wire             rd_ready,
    output wire [WIDTH-1:0] rd_data,
    output reg  [CNT_W-1:0] count
);

  // The RAM read takes a cycle, so we keep up to two entries in flops at the
  // output. A read is issued only when the buffer has room for it one cycle
  // later. While the RAM is empty a push goes straight to the buffer, so the
  // head is valid whenever the count is not zero.

  localparam integer DEPTH_LAST = DEPTH - 1;
  localparam [CNT_W-1:0] COUNT_FULL = DEPTH[CNT_W-1:0];
  localparam [CNT_W-1:0] COUNT_ONE = 1;
  localparam [ADDR_W-1:0] ADDR_LAST = DEPTH_LAST[ADDR_W-1:0];
  localparam [ADDR_W-1:0] ADDR_ONE = 1;
  localparam [1:0] BUFFER_EMPTY = 2'd0;
  localparam [1:0] BUFFER_ONE = 2'd1;

  reg running;
  reg [ADDR_W-1:0] wr_addr;
  reg [ADDR_W-1:0] rd_addr;
  reg [CNT_W-1:0] ram_count;
  reg ram_pending;
  reg [1:0] buffer_count;
  reg [WIDTH-1:0] buffer_head;
  reg [WIDTH-1:0] buffer_tail;
  wire [WIDTH-1:0] ram_rd_data;

  wire push = wr_valid && wr_ready;
  wire pop = rd_valid && rd_ready;
  wire ram_empty = (ram_count == {CNT_W{1'b0}});

  // Room left in the buffer after this cycle, counting the read in flight
  wire [1:0] buffer_claimed = buffer_count + {1'b0, ram_pending};
  wire read_room = (buffer_claimed <= BUFFER_ONE + {1'b0, pop});
  wire ram_rd_en = !ram_empty && read_room;
  wire direct = push && ram_empty && read_room;
  wire ram_wr_en = push && !direct;

  // Entries arriving at the buffer, the RAM word ahead of a direct push
  wire [1:0] buffer_kept = buffer_count - {1'b0, pop};
  wire [1:0] buffer_next = buffer_kept + {1'b0, ram_pending} + {1'b0, direct};
  wire buffer_load = pop || ram_pending || direct;
  wire [WIDTH-1:0] buffer_first = ram_pending ? ram_rd_data : wr_data;

  assign wr_ready = running && (count != COUNT_FULL);
  assign rd_valid = (buffer_count != BUFFER_EMPTY);
  assign rd_data  = buffer_head;

  mw_ram_1r1w #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk    (clk),
      .rd_en  (ram_rd_en),
      .rd_addr(rd_addr),
      .rd_data(ram_rd_data),
      .wr_en  (ram_wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data)
  );

  // Not ready while in reset, so nothing is accepted into a slot that reset
  // is clearing. Writes start one cycle after reset is released.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  // RAM pointers and counts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_addr     <= {ADDR_W{1'b0}};
      rd_addr     <= {ADDR_W{1'b0}};
      ram_count   <= {CNT_W{1'b0}};
      ram_pending <= 1'b0;
      count       <= {CNT_W{1'b0}};
    end else begin
      ram_pending <= ram_rd_en;
      if (ram_wr_en) begin
        wr_addr <= (wr_addr == ADDR_LAST) ? {ADDR_W{1'b0}} : wr_addr + ADDR_ONE;
      end
      if (ram_rd_en) begin
        rd_addr <= (rd_addr == ADDR_LAST) ? {ADDR_W{1'b0}} : rd_addr + ADDR_ONE;
      end
      if (ram_wr_en && !ram_rd_en) begin
        ram_count <= ram_count + COUNT_ONE;
      end else if (ram_rd_en && !ram_wr_en) begin
        ram_count <= ram_count - COUNT_ONE;
      end
      if (push && !pop) begin
        count <= count + COUNT_ONE;
      end else if (pop && !push) begin
        count <= count - COUNT_ONE;
      end
    end
  end

  // Output buffer occupancy
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_count <= BUFFER_EMPTY;
    end else begin
      buffer_count <= buffer_next;
    end
  end

  // Output buffer data
  always @(posedge clk) begin
    if (buffer_load) begin
      if (buffer_kept == BUFFER_EMPTY) begin
        buffer_head <= buffer_first;
        buffer_tail <= wr_data;
      end else if (buffer_kept == BUFFER_ONE) begin
        if (pop) begin
          buffer_head <= buffer_tail;
        end
        buffer_tail <= buffer_first;
      end
    end
  end

endmodule
