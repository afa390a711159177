// Allocator input stage checker

module lnc_alloc_in_chk #(
    parameter int unsigned NVC = 10
) (
    input logic                                                            clk,
    input logic                                                            rst_n,
    input logic                [          NVC-1:0]                         front_valid,
    input lnc_pkg::flit_kind_e [          NVC-1:0]                         front_kind,
    input logic                [          NVC-1:0]                         front_switch,
    input logic                                                            read_valid,
    input logic                [lnc_pkg::VC_W-1:0]                         read_vc,
    input logic                [          NVC-1:0]                         active,
    input logic                [          NVC-1:0][lnc_pkg::NUM_PORTS-1:0] out_port_hot,
    input logic                [          NVC-1:0][     lnc_pkg::VC_W-1:0] out_vc,
    input logic                [          NVC-1:0]                         va_won
);
  import lnc_pkg::*;

  a_read_front :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> front_valid[read_vc])
  else $error("read of empty VC %0d", read_vc);

  a_read_no_switch :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid && front_kind[read_vc][0] |-> !front_switch[read_vc])
  else $error("head of VC %0d read while switching", read_vc);

  for (genvar v = 0; v < NVC; v++) begin : g_vc
    // Route state of a VC is loaded only from a head at its front
    a_route_at_head :
    assert property (@(posedge clk) disable iff (!rst_n)
        va_won[v] |-> front_valid[v] && front_kind[v][0] && !active[v])
    else $error("VC %0d route loaded without a head at the front", v);

    a_route_stable :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        active[v]
    ) && active[v] |-> $stable(
        {out_port_hot[v], out_vc[v]}
    ))
    else $error("VC %0d route changed inside a packet", v);

    // Track packets whose head has gone
    logic in_packet;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        in_packet <= 1'b0;
      end else if (read_valid && read_vc == VC_W'(v)) begin
        in_packet <= !front_kind[v][1];
      end
    end

    a_no_head_inside :
    assert property (@(posedge clk) disable iff (!rst_n)
        in_packet && front_valid[v] |-> !front_kind[v][0])
    else $error("head found inside a packet on VC %0d", v);

    a_active_inside :
    assert property (@(posedge clk) disable iff (!rst_n) in_packet |-> active[v])
    else $error("VC %0d lost its route inside a packet", v);
  end

endmodule
