// Stream sender unit queue checker

module lnc_axis_ni_send_unit_chk (
    input logic clk,
    input logic rst_n,
    input logic push,
    input logic unit_in_ready
);

  // Push only into a queue with room
  a_unit_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> unit_in_ready)
  else $error("unit pushed into a full queue");

endmodule
