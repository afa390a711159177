// Response buffer checker

module lnc_axi_ni_rob_chk #(
    parameter  int DEPTH  = 512,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input logic              clk,
    input logic              rst_n,
    input logic              wr_en,
    input logic [ADDR_W-1:0] wr_addr,
    input logic              rd_en,
    input logic [ADDR_W-1:0] rd_addr
);

  // Read no beat in the cycle it is written
  // The RAM would return the old word, so a read that catches up with the
  // write pointer means a completion was released before its data.
  a_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en && rd_en |-> wr_addr != rd_addr)
  else $error("buffer word %0d read in the cycle it is written", rd_addr);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {wr_en, rd_en}
  ) && (!wr_en || !$isunknown(
      wr_addr
  )) && (!rd_en || !$isunknown(
      rd_addr
  )))
  else $error("unknown buffer enable or address");

endmodule
