// Equivalence proof of mutant row 8: miter of the two, outputs must agree after reset
module frag_miter (clk, rst_n, mem_wr_valid, mem_wr_ready, mem_wr_is_dir, mem_wr_tag, mem_b_valid, mem_b_tag, sweep_state);
  input wire clk, rst_n, mem_wr_valid, mem_wr_ready, mem_wr_is_dir, mem_b_valid;
  input wire [5:0] mem_wr_tag, mem_b_tag;
  input wire [1:0] sweep_state;
  wire g_done, m_done, g_wb, m_wb;
  wire [5:0] g_h, m_h;
  frag_gold gold (.clk(clk), .rst_n(rst_n), .mem_wr_valid(mem_wr_valid), .mem_wr_ready(mem_wr_ready), .mem_wr_is_dir(mem_wr_is_dir), .mem_wr_tag(mem_wr_tag), .mem_b_valid(mem_b_valid), .mem_b_tag(mem_b_tag), .sweep_state(sweep_state), .dir_done_valid(g_done), .dir_done_handler(g_h), .b_wb_valid_out(g_wb));
  frag_gate gate (.clk(clk), .rst_n(rst_n), .mem_wr_valid(mem_wr_valid), .mem_wr_ready(mem_wr_ready), .mem_wr_is_dir(mem_wr_is_dir), .mem_wr_tag(mem_wr_tag), .mem_b_valid(mem_b_valid), .mem_b_tag(mem_b_tag), .sweep_state(sweep_state), .dir_done_valid(m_done), .dir_done_handler(m_h), .b_wb_valid_out(m_wb));
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @* if (!started) assume (!rst_n);
  always @* if (started) begin
    assert (g_done == m_done);
    assert (g_h == m_h);
    assert (g_wb == m_wb);
  end
endmodule
