// Flop FIFO checker

module lnc_axi_ni_fifo_chk #(
    parameter int DEPTH = 2,
    parameter bit RESERVED = 1'b0,
    parameter int COUNT_W = 2
) (
    input logic               clk,
    input logic               rst_n,
    input logic               in_valid,
    input logic               in_ready,
    input logic               out_valid,
    input logic               out_ready,
    input logic [COUNT_W-1:0] count
);

  // A producer that reserved space never meets a full FIFO
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) RESERVED && in_valid |-> in_ready)
  else $error("push into a full FIFO of depth %0d is lost", DEPTH);

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH))
  else $error("FIFO count %0d past depth %0d", count, DEPTH);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {in_valid, count}
  ) && (!out_valid || !$isunknown(
      out_ready
  )))
  else $error("unknown FIFO control");

endmodule
