// Stream NI mesh side checker

module lnc_axis_ni_mesh_chk (
    input logic clk,
    input logic rst_n,
    input logic credit_in_valid,
    input logic notice_in_valid,
    input logic class1_valid,
    input logic class1_ready
);

  // Sink class 1 without condition
  a_class1_sunk :
  assert property (@(posedge clk) disable iff (!rst_n) class1_valid |-> class1_ready)
  else $error("class 1 flit held at the NI");

  // Decode one message per flit
  a_one_kind :
  assert property (@(posedge clk) disable iff (!rst_n) !(credit_in_valid && notice_in_valid))
  else $error("flit decoded as both credit and notice");

endmodule
