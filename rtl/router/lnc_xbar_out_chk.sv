// Output unit checker

module lnc_xbar_out_chk #(
    parameter int unsigned FLIT_W = lnc_pkg::FLIT_W_DEFAULT,
    parameter int unsigned NUM_VC = lnc_pkg::NUM_VC_DEFAULT,
    parameter int unsigned NUM_RVC = lnc_pkg::NUM_RVC_DEFAULT,
    localparam int unsigned NVC = lnc_pkg::NUM_CLASSES * (NUM_VC + NUM_RVC)
) (
    input logic                                                                clk,
    input logic                                                                rst_n,
    input logic                 [lnc_pkg::NUM_PORTS-1:0]                       in_valid,
    input logic                                                                st_valid_q,
    input lnc_pkg::port_e                                                      st_in_port_q,
    input logic                                                                st_valid,
    input logic                 [     lnc_pkg::VC_W-1:0]                       st_vc,
    input logic                                                                va_valid,
    input logic                 [     lnc_pkg::VC_W-1:0]                       va_vc,
    input lnc_pkg::credit_msg_t                                                credit_msg,
    input logic                 [               NVC-1:0]                       allocated,
    input logic                 [               NVC-1:0][lnc_pkg::DEPTH_W-1:0] counter,
    input logic                 [               NVC-1:0][lnc_pkg::DEPTH_W-1:0] depth,
    input lnc_pkg::flit_sb_t    [lnc_pkg::NUM_PORTS-1:0]                       in_sb,
    input logic                 [lnc_pkg::NUM_PORTS-1:0][          FLIT_W-1:0] in_data,
    input logic                                                                probe_take,
    input logic                 [     lnc_pkg::VC_W-1:0]                       probe_vc,
    input logic                                                                probe_q,
    input logic                                                                ready
);
  import lnc_pkg::*;

  a_flit_present :
  assert property (@(posedge clk) disable iff (!rst_n) st_valid_q |-> in_valid[st_in_port_q])
  else $error("granted input %0d presented no flit", st_in_port_q);

  a_grant_credit :
  assert property (@(posedge clk) disable iff (!rst_n) st_valid |-> counter[st_vc] != '0)
  else $error("grant on VC %0d without credit", st_vc);

  a_va_unallocated :
  assert property (@(posedge clk) disable iff (!rst_n) va_valid |-> !allocated[va_vc])
  else $error("VC %0d allocated twice", va_vc);

  a_credit_vc :
  assert property (@(posedge clk) disable iff (!rst_n)
      credit_msg.op != CREDIT_NONE |-> credit_msg.vc < VC_W'(NVC))
  else $error("credit for unknown VC %0d", credit_msg.vc);

  head_t granted_head;

  assign granted_head = head_t'(in_data[st_in_port_q][HEAD_W-1:0]);

  // Probe flits use a free grant slot, a recovery VC and no credit
  a_probe_alone :
  assert property (@(posedge clk) disable iff (!rst_n) probe_take |-> !st_valid && ready)
  else $error("probe flit taken beside a switch grant or toward a busy link");

  a_probe_slot :
  assert property (@(posedge clk) disable iff (!rst_n) probe_q |-> !st_valid_q)
  else $error("probe flit and a switched flit in one cycle");

  a_probe_recovery :
  assert property (@(posedge clk) disable iff (!rst_n) probe_take |-> vc_is_recovery(
      probe_vc, NUM_VC, NUM_RVC
  ))
  else $error("probe flit on normal VC %0d", probe_vc);

  a_probe_not_switched :
  assert property (@(posedge clk) disable iff (!rst_n)
      st_valid_q && in_sb[st_in_port_q].kind == FLIT_SINGLE
      |-> granted_head.ptype != PKT_PROBE)
  else $error("probe flit took a switch grant and a credit");

  for (genvar w = 0; w < NVC; w++) begin : g_vc
    a_counter_range :
    assert property (@(posedge clk) disable iff (!rst_n) counter[w] <= depth[w])
    else $error("VC %0d holds %0d credits above depth %0d", w, counter[w], depth[w]);

    a_return_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        credit_msg.op == CREDIT_RETURN && credit_msg.vc == VC_W'(w)
        |-> counter[w] < depth[w] || (st_valid && st_vc == VC_W'(w)))
    else $error("credit returned to full VC %0d", w);

    a_shrink_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        credit_msg.op == CREDIT_SHRINK && credit_msg.vc == VC_W'(w)
        |-> depth[w] > counter[w] - DEPTH_W'(st_valid && st_vc == VC_W'(w)))
    else $error("VC %0d shrunk below its credits", w);

    a_grow_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        credit_msg.op == CREDIT_GROW && credit_msg.vc == VC_W'(w) |-> depth[w] != '1)
    else $error("VC %0d grew past the counter width", w);
  end

endmodule
