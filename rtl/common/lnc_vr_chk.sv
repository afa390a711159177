// Valid/ready handshake checker

module lnc_vr_chk #(
    parameter int WIDTH = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             valid,
    input logic             ready,
    input logic [WIDTH-1:0] data
);

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(valid))
  else $error("unknown valid");

  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(ready))
  else $error("unknown ready");

  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> valid)
  else $error("valid dropped before ready");

  a_data_held :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> $stable(data))
  else $error("data changed before ready");

endmodule
