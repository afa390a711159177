// Stream segment delivery checker

module lnc_axis_ni_deliver_chk (
    input logic clk,
    input logic rst_n,
    input logic tile_up,
    input logic start,
    input logic busy,
    input logic q_in_valid,
    input logic q_in_ready,
    input logic rd_pending,
    input logic end_push,
    input logic out_valid,
    input logic out_ready,
    input logic delivered
);

  // Read units only with room in the queue
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) q_in_valid |-> q_in_ready)
  else $error("unit read into a full queue");

  // Push one entry per cycle
  a_one_push :
  assert property (@(posedge clk) disable iff (!rst_n) !(rd_pending && end_push))
  else $error("unit and added end beat pushed together");

  // Hold beats until taken
  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n || !tile_up)
                   out_valid && !out_ready |=> out_valid || !tile_up)
  else $error("beat withdrawn before the crossing took it");

  // Start a delivery only when idle
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy)
  else $error("delivery started while busy");

  // Finish only a running delivery
  a_delivered_busy :
  assert property (@(posedge clk) disable iff (!rst_n) delivered |-> busy)
  else $error("segment finished while idle");

  c_delivered :
  cover property (@(posedge clk) disable iff (!rst_n) delivered);

endmodule
