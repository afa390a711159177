// Route computation checker

module lnc_route_chk #(
    parameter int unsigned FLIT_W = lnc_pkg::FLIT_W_DEFAULT
) (
    input logic                           clk,
    input logic                           rst_n,
    input lnc_pkg::coord_t                tile,
    input logic                           in_valid,
    input lnc_pkg::flit_sb_t              in_sb,
    input logic              [FLIT_W-1:0] in_data,
    input logic                           out_valid,
    input lnc_pkg::flit_sb_t              out_sb,
    input logic              [FLIT_W-1:0] out_data,
    input lnc_pkg::port_e                 route_port,
    input logic                           route_switch
);
  import lnc_pkg::*;

  head_t in_head;
  head_t out_head;
  logic  head_valid;

  assign in_head = head_t'(in_data[HEAD_W-1:0]);
  assign out_head = head_t'(out_data[HEAD_W-1:0]);
  assign head_valid = in_valid && in_sb.kind[0];

  a_pass_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid == in_valid && (!in_valid || out_sb == in_sb))
  else $error("route changed valid or sideband");

  a_body_unchanged :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_sb.kind[0] |-> out_data == in_data)
  else $error("route changed a body flit");

  a_port_known :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid |-> route_port <= PORT_WEST)
  else $error("head with unknown output port %0d", route_port);

  a_port_productive :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_valid && in_head.ptype != PKT_PROBE |-> route_port == xy_port(
      tile, in_head.dst
  ))
  else $error("head routed to port %0d off its XY path", route_port);

  a_next_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_valid && route_port != PORT_LOCAL
      |-> out_head.la_port == xy_port(
      neighbor(tile, route_port), in_head.dst
  ))
  else $error("lookahead port %0d is wrong", out_head.la_port);

  a_age :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_valid |-> out_head.age == ((in_head.age == '1) ? in_head.age : in_head.age + 1'b1))
  else $error("age %0d became %0d", in_head.age, out_head.age);

  a_switch_head :
  assert property (@(posedge clk) disable iff (!rst_n) route_switch |-> head_valid)
  else $error("switch raised without a head");

endmodule
