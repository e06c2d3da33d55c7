// Matched-set write-back at EVICT: one burst over the changed lines, then its data beats
module mw_rul_wb (
    clk,
    rst_n,
    load,
    load_addr,
    load_first,
    load_last,
    load_set,
    idle,
    req_busy,
    mem_wr_valid,
    mem_wr_ready,
    mem_wr_addr,
    mem_wr_len,
    mem_wr_tag,
    mem_wdat_valid,
    mem_wdat_ready,
    mem_wdat_data,
    mem_wdat_last
);
  `include "mw_mem_if.vh"
  `include "mw_rul_defs.vh"

  input wire clk;
  input wire rst_n;

  input wire load;
  input wire [DRAM_ADDR_W-1:0] load_addr;
  input wire [1:0] load_first;
  input wire [1:0] load_last;
  input wire [RUL_SET_W-1:0] load_set;
  output wire idle;
  output wire req_busy;

  output wire mem_wr_valid;
  input wire mem_wr_ready;
  output wire [DRAM_ADDR_W-1:0] mem_wr_addr;
  output wire [MEM_LEN_W-1:0] mem_wr_len;
  output wire [MEM_TAG_W-1:0] mem_wr_tag;
  output wire mem_wdat_valid;
  input wire mem_wdat_ready;
  output wire [DRAM_DATA_W-1:0] mem_wdat_data;
  output wire mem_wdat_last;

  localparam [1:0] WB_IDLE = 2'd0;
  localparam [1:0] WB_REQ = 2'd1;
  localparam [1:0] WB_DATA = 2'd2;

  reg [1:0] wb_state;
  reg [DRAM_ADDR_W-1:0] wb_addr;
  reg [1:0] wb_line;
  reg [1:0] wb_last;
  reg [1:0] wb_first;
  reg [RUL_SET_W-1:0] wb_set;

  assign idle = (wb_state == WB_IDLE);
  assign req_busy = (wb_state == WB_REQ);

  // Every write carries tag 0, so two write-backs of one flow complete in issue order
  assign mem_wr_valid = (wb_state == WB_REQ);
  assign mem_wr_addr = wb_addr;
  assign mem_wr_len = {{(MEM_LEN_W - 2) {1'b0}}, wb_last - wb_first};
  assign mem_wr_tag = {MEM_TAG_W{1'b0}};

  assign mem_wdat_valid = (wb_state == WB_DATA);
  assign mem_wdat_data = {
    {(DRAM_DATA_W - RUL_LINE_W) {1'b0}}, wb_set[wb_line*RUL_LINE_W+:RUL_LINE_W]
  };
  assign mem_wdat_last = (wb_line == wb_last);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_state <= WB_IDLE;
      wb_line  <= 2'd0;
      wb_last  <= 2'd0;
      wb_first <= 2'd0;
    end else begin
      case (wb_state)
        WB_IDLE: begin
          if (load) begin
            wb_state <= WB_REQ;
            wb_line  <= load_first;
            wb_first <= load_first;
            wb_last  <= load_last;
          end
        end
        WB_REQ: begin
          if (mem_wr_ready) begin
            wb_state <= WB_DATA;
          end
        end
        WB_DATA: begin
          if (mem_wdat_ready) begin
            if (wb_line == wb_last) begin
              wb_state <= WB_IDLE;
            end else begin
              wb_line <= wb_line + 2'd1;
            end
          end
        end
        default: wb_state <= WB_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (load && idle) begin
      wb_addr <= load_addr;
      wb_set  <= load_set;
    end
  end

endmodule
