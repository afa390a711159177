// Allocator input stage checker

module lnc_alloc_in_chk #(
    parameter int unsigned NUM_VC = lnc_pkg::NUM_VC_DEFAULT,
    parameter int unsigned NUM_RVC = lnc_pkg::NUM_RVC_DEFAULT,
    localparam int unsigned NVC = lnc_pkg::NUM_CLASSES * (NUM_VC + NUM_RVC)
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
    input logic                [          NVC-1:0]                         va_won,
    input logic                                                            sa_granted,
    input logic                                                            peek_grant,
    input logic                [lnc_pkg::VC_W-1:0]                         peek_vc,
    input logic                [          NVC-1:0]                         switch_front,
    input logic                [          NVC-1:0]                         sinking,
    input logic                [          NVC-1:0]                         drop_mode,
    input logic                [          NVC-1:0]                         discard,
    input logic                [          NVC-1:0]                         hold,
    input logic                [          NVC-1:0]                         bind_load,
    input lnc_pkg::port_e      [          NVC-1:0]                         bind_port,
    input logic                [          NVC-1:0][     lnc_pkg::VC_W-1:0] bind_vc,
    input logic                [          NVC-1:0]                         rewind,
    input logic                [          NVC-1:0]                         sink_packet,
    input logic                [          NVC-1:0]                         notice_q,
    input logic                                                            notice_sent,
    input logic                [          NVC-1:0]                         read_keep,
    input logic                [          NVC-1:0]                         settle,
    input logic                [          NVC-1:0]                         recall
);
  import lnc_pkg::*;

  a_read_front :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> front_valid[read_vc])
  else $error("read of empty VC %0d", read_vc);

  // A switching head is read only by a peek, a sink or once it is bound
  a_read_no_switch :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid && front_kind[read_vc][0] && front_switch[read_vc]
      |-> peek_grant || drop_mode[read_vc] || active[read_vc] || notice_q[read_vc])
  else $error("head of VC %0d read while switching", read_vc);

  a_peek_switching :
  assert property (@(posedge clk) disable iff (!rst_n)
      peek_grant |-> switch_front[peek_vc] && read_valid && read_vc == peek_vc && !sa_granted)
  else $error("peek of VC %0d, which shows no switching head", peek_vc);

  a_notice_once :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(notice_q))
  else $error("notices pending on several VCs %b", notice_q);

  a_notice_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      notice_sent |-> sa_granted && notice_q[read_vc] && front_kind[read_vc][0])
  else $error("notice sent without its head");

  for (genvar v = 0; v < NVC; v++) begin : g_vc
    localparam bit RECOVERY = vc_is_recovery(VC_W'(v), NUM_VC, NUM_RVC);

    logic read_here;
    logic switch_read;
    logic bound;
    port_e bound_port;
    logic [VC_W-1:0] bound_vc;

    assign read_here   = read_valid && read_vc == VC_W'(v) && !peek_grant;
    assign switch_read = read_here && sa_granted;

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

    // Recovery VCs are bound by the probe unit, never allocated
    a_recovery_no_va :
    assert property (@(posedge clk) disable iff (!rst_n) va_won[v] |-> !RECOVERY)
    else $error("recovery VC %0d was VC-allocated", v);

    a_bind_legal :
    assert property (@(posedge clk) disable iff (!rst_n)
        bind_load[v] |-> !active[v] && (RECOVERY || switch_front[v]))
    else $error("bind of VC %0d, which is neither switching nor a free recovery VC", v);

    a_bind_onto_recovery :
    assert property (@(posedge clk) disable iff (!rst_n) bind_load[v] |-> vc_is_recovery(
        bind_vc[v], NUM_VC, NUM_RVC
    ) && bind_port[v] <= PORT_WEST)
    else $error("VC %0d bound onto VC %0d of port %0d", v, bind_vc[v], bind_port[v]);

    a_sink_switching :
    assert property (@(posedge clk) disable iff (!rst_n) sink_packet[v] |-> switch_front[v])
    else $error("sink of VC %0d, which shows no switching head", v);

    a_rewind_held :
    assert property (@(posedge clk) disable iff (!rst_n) rewind[v] |-> hold[v])
    else $error("rewind of VC %0d outside hold", v);

    // Kept reads never mix with a circuit's own copies
    a_keep_outside_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        (read_keep[v] || settle[v] || recall[v]) |-> !hold[v] && !RECOVERY)
    else $error("VC %0d keeps a read under a circuit hold", v);

    a_recall_no_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        recall[v] |-> !read_here && !va_won[v] && !bind_load[v])
    else $error("VC %0d read, allocated or bound in the cycle of its recall", v);

    a_verdict_once :
    assert property (@(posedge clk) disable iff (!rst_n) !(settle[v] && recall[v]))
    else $error("VC %0d settled and recalled at once", v);

    // A recalled head was read two cycles before with its VC kept
    a_recall_after_keep :
    assert property (@(posedge clk) disable iff (!rst_n)
        recall[v] |-> $past(read_keep[v] && read_here && front_kind[v][0], 2))
    else $error("VC %0d recalled without a kept head two cycles before", v);

    // Track the binding of every VC
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        bound <= 1'b0;
        bound_port <= PORT_LOCAL;
        bound_vc <= '0;
      end else if (bind_load[v]) begin
        bound <= 1'b1;
        bound_port <= bind_port[v];
        bound_vc <= bind_vc[v];
      end else if (!active[v]) begin
        bound <= 1'b0;
      end
    end

    a_recovery_bound_port :
    assert property (@(posedge clk) disable iff (!rst_n)
        switch_read |-> !RECOVERY || (bound && active[v]
        && out_port_hot[v] == (NUM_PORTS)'(1) << bound_port && out_vc[v] == bound_vc))
    else $error("recovery VC %0d sent a flit outside its binding", v);

    // Track packets whose head has gone
    // Peeks pop nothing, a rewind brings the head back to the front, and a
    // discarded circuit's packet is abandoned, so its tail may never come.
    logic in_packet;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        in_packet <= 1'b0;
      end else if (rewind[v] || recall[v] || discard[v]) begin
        in_packet <= 1'b0;
      end else if (read_here) begin
        in_packet <= !front_kind[v][1];
      end
    end

    a_no_head_inside :
    assert property (@(posedge clk) disable iff (!rst_n)
        in_packet && front_valid[v] |-> !front_kind[v][0])
    else $error("head found inside a packet on VC %0d", v);

    a_active_inside :
    assert property (@(posedge clk) disable iff (!rst_n)
        in_packet |-> active[v] || sinking[v] || drop_mode[v])
    else $error("VC %0d lost its route inside a packet", v);
  end

endmodule
