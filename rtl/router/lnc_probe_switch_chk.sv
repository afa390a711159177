// Switch context checker

module lnc_probe_switch_chk #(
    parameter int unsigned NUM_VC = lnc_pkg::NUM_VC_DEFAULT,
    parameter int unsigned NUM_RVC = lnc_pkg::NUM_RVC_DEFAULT,
    localparam int unsigned NVC = lnc_pkg::NUM_CLASSES * (NUM_VC + NUM_RVC)
) (
    // A checker reads only the fields and bits that its rules need.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic rst_n,
    input logic [NVC-1:0] switch_front,
    input logic peek_valid,
    input logic [lnc_pkg::VC_W-1:0] peek_vc,
    input logic peek_grant,
    input logic [NVC-1:0] bind_load,
    input logic [NVC-1:0][lnc_pkg::VC_W-1:0] bind_vc,
    input logic [NVC-1:0] hold,
    input logic [NVC-1:0] release_held,
    input logic [NVC-1:0] rewind,
    input logic [NVC-1:0] sink_packet,
    input logic notice_valid,
    input logic [lnc_pkg::VC_W-1:0] notice_vc,
    input lnc_pkg::head_t notice_head,
    input logic notice_sent,
    input logic notice_cancel,
    input lnc_pkg::port_e notice_port,
    input lnc_pkg::fault_map_t fault_map
    /* verilator lint_on UNUSEDSIGNAL */
);
  import lnc_pkg::*;

  for (genvar v = 0; v < NVC; v++) begin : g_vc
    localparam logic [VC_W-1:0] VC = VC_W'(v);
    localparam bit RECOVERY = vc_is_recovery(VC, NUM_VC, NUM_RVC);

    if (RECOVERY) begin : g_recovery
      a_normal_only :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(bind_load[v] || hold[v] || release_held[v] || rewind[v] || sink_packet[v]))
      else $error("switch control on recovery VC %0d", v);
    end else begin : g_normal
      // A normal VC may wait on a recovery VC of its class, and class 0 on
      // class 1 for a notice circuit, never the reverse
      a_bind_target :
      assert property (@(posedge clk) disable iff (!rst_n)
          bind_load[v] |-> switch_front[v]
            && vc_is_recovery(
          bind_vc[v], NUM_VC, NUM_RVC
      ) && vc_class(
          bind_vc[v], NUM_VC, NUM_RVC
      ) >= vc_class(
          VC, NUM_VC, NUM_RVC
      ))
      else $error("switch bind of VC %0d to VC %0d", v, bind_vc[v]);

      a_sink_front :
      assert property (@(posedge clk) disable iff (!rst_n) sink_packet[v] |-> switch_front[v])
      else $error("sink of VC %0d without a switching head", v);

      a_release_drops_hold :
      assert property (@(posedge clk) disable iff (!rst_n) release_held[v] |-> !hold[v])
      else $error("hold stays up with release of VC %0d", v);
    end
  end

  a_peek_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      peek_valid && !peek_grant && switch_front[peek_vc] |=> peek_valid && $stable(
      peek_vc
  ))
  else $error("peek dropped before its grant");

  a_notice_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      notice_valid && !notice_sent && !notice_cancel |=> notice_valid && $stable(
      notice_vc
  ) && $stable(
      notice_head
  ))
  else $error("notice dropped before it was sent");

  a_notice_cancel :
  assert property (@(posedge clk) disable iff (!rst_n)
      notice_cancel |-> !notice_sent && notice_port != PORT_LOCAL
        && (fault_map.own_dead[mesh_index(
      notice_port
  )] || fault_map.neighbor_router_dead[mesh_index(
      notice_port
  )]))
  else $error("notice given up while its port %0d lives", notice_port);

  a_notice_form :
  assert property (@(posedge clk) disable iff (!rst_n)
      notice_valid |-> notice_head.ptype == PKT_NOTICE && notice_head.mclass
        && notice_head.resp == RESP_DECERR && !vc_class(
      notice_vc, NUM_VC, NUM_RVC
  ))
  else $error("malformed notice");

endmodule
