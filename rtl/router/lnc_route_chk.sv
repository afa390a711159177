// Route computation checker

module lnc_route_chk #(
    parameter int unsigned FLIT_W  = lnc_pkg::FLIT_W_DEFAULT,
    parameter int unsigned NUM_VC  = lnc_pkg::NUM_VC_DEFAULT,
    parameter int unsigned NUM_RVC = lnc_pkg::NUM_RVC_DEFAULT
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
    input logic                           route_switch,
    input logic                           arrive_valid,
    input logic                           link_dead
);
  import lnc_pkg::*;

  head_t in_head;
  head_t out_head;
  logic  head_valid;
  logic  xy_head;

  // Heads on recovery VCs follow their circuit, not the XY route
  assign in_head = head_t'(in_data[HEAD_W-1:0]);
  assign out_head = head_t'(out_data[HEAD_W-1:0]);
  assign head_valid = in_valid && in_sb.kind[0];
  assign xy_head = head_valid && !vc_is_recovery(in_sb.vc, NUM_VC, NUM_RVC);

  a_pass_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && !arrive_valid |-> out_valid && out_sb == in_sb)
  else $error("route changed valid or sideband");

  // Probes leave stage 1 toward the probe unit and never reach the pool
  a_probe_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      arrive_valid |-> in_valid && in_sb.kind == FLIT_SINGLE && !out_valid
      && vc_is_recovery(
      in_sb.vc, NUM_VC, NUM_RVC
  ) && in_head.ptype == PKT_PROBE)
  else $error("probe arrival without a probe flit, or a probe written");

  a_probe_not_switched :
  assert property (@(posedge clk) disable iff (!rst_n) arrive_valid |-> !route_switch)
  else $error("probe flagged for circuit mode");

  // Only a dead link makes the route write a flit of its own
  a_closing_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !in_valid |-> link_dead && out_sb.kind == FLIT_TAIL && out_sb.poison
      && out_data == '0)
  else $error("flit written without an input flit on a live link");

  a_body_unchanged :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_sb.kind[0] |-> out_data == in_data)
  else $error("route changed a body flit");

  a_port_known :
  assert property (@(posedge clk) disable iff (!rst_n) xy_head |-> route_port <= PORT_WEST)
  else $error("head with unknown output port %0d", route_port);

  a_port_productive :
  assert property (@(posedge clk) disable iff (!rst_n) xy_head |-> route_port == xy_port(
      tile, in_head.dst
  ))
  else $error("head routed to port %0d off its XY path", route_port);

  a_next_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      xy_head && route_port != PORT_LOCAL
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
