// NI mesh side checker

module lnc_axi_ni_mesh_chk #(
    parameter int NUM_VC = 2,
    parameter int NUM_RVC = 3,
    parameter int VC_DEPTH = 8,
    parameter int RVC_DEPTH = 4,
    parameter int SOURCES = 4,
    parameter int CREDIT_W = 6,
    parameter int COUNT_W = 5,
    localparam int VCS = lnc_pkg::NUM_CLASSES * NUM_VC,
    localparam int NVC = lnc_pkg::NUM_CLASSES * (NUM_VC + NUM_RVC),
    localparam int TAG_W = lnc_pkg::TAG_W,
    localparam int NUM_TAGS = lnc_ni_pkg::NUM_TAGS,
    localparam int SLOT_W = lnc_ni_pkg::TARGET_ID_W,
    localparam int NUM_SLOTS = lnc_ni_pkg::NUM_SLOTS
) (
    input logic clk,
    input logic rst_n,

    // Injection credits
    input logic                send,
    input logic [     VCS-1:0] sent_vc,
    input logic [CREDIT_W-1:0] credit    [VCS],
    input logic [ SOURCES-1:0] src_active,
    input logic [ SOURCES-1:0] src_take,
    input logic [ SOURCES-1:0] abort_held,

    // Ejection buffers
    input logic                     eject_valid,
    input logic [lnc_pkg::VC_W-1:0] eject_vc,
    input logic [      COUNT_W-1:0] count      [NVC],

    // Tags and slots
    input logic                 accept,
    input logic                 check_match,
    input logic                 register_valid,
    input logic [    TAG_W-1:0] register_tag,
    input logic [ NUM_TAGS-1:0] tag_valid,
    input logic                 alloc_fire,
    input logic                 alloc_ok,
    input logic                 free_fire,
    input logic [   SLOT_W-1:0] free_slot,
    input logic [NUM_SLOTS-1:0] slot_valid,

    // Stamps
    input lnc_pkg::stamp_t  register_stamp,
    input logic [TAG_W-1:0] accept_tag,
    input lnc_pkg::stamp_t  accept_stamp,
    input logic             response_fresh,
    input logic             request_fresh
);

  import lnc_pkg::*;

  // Never send without a credit, never hold more than the depth
  for (genvar v = 0; v < VCS; v++) begin : g_credit
    a_credit_positive :
    assert property (@(posedge clk) disable iff (!rst_n) send && sent_vc[v] |-> credit[v] != '0)
    else $error("flit sent on VC %0d without a credit", v);

    a_credit_range :
    assert property (@(posedge clk) disable iff (!rst_n) credit[v] <= CREDIT_W'(VC_DEPTH))
    else $error("VC %0d holds %0d credits, more than its depth", v, credit[v]);
  end

  // End a cut packet with its poisoned tail before the source goes on
  for (genvar s = 0; s < SOURCES; s++) begin : g_abort
    a_abort_open :
    assert property (@(posedge clk) disable iff (!rst_n) abort_held[s] |-> src_active[s])
    else $error("abort held for source %0d with no packet open", s);

    a_abort_first :
    assert property (@(posedge clk) disable iff (!rst_n) abort_held[s] |-> !src_take[s])
    else $error("flit of source %0d taken ahead of its poisoned tail", s);
  end

  // Never take a flit into a full ejection buffer
  for (genvar v = 0; v < NVC; v++) begin : g_eject
    a_eject_space :
    assert property (@(posedge clk) disable iff (!rst_n)
                     eject_valid && (int'(eject_vc) == v) |->
                     int'(count[v]) < vc_depth(
        VC_W'(v), NUM_VC, NUM_RVC, VC_DEPTH, RVC_DEPTH
    ))
    else $error("flit ejected into full VC %0d", v);
  end

  // Match every response to one open tag
  a_accept_match :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> check_match)
  else $error("response taken without an open tag");

  a_register_free :
  assert property (@(posedge clk) disable iff (!rst_n) register_valid |-> !tag_valid[register_tag])
  else $error("request sent with tag %0d, which is still open", register_tag);

  // Take only the answer of the open use, stamped in its own slice
  lnc_pkg::stamp_t opened[NUM_TAGS];

  always_ff @(posedge clk) begin
    if (register_valid) begin
      opened[register_tag] <= register_stamp;
    end
  end

  a_accept_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> response_fresh)
  else $error("answer taken with an expired stamp");

  a_accept_stamp :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> accept_stamp == opened[accept_tag])
  else $error("answer for tag %0d carries stamp %0d, its use was sent in slice %0d", accept_tag,
              accept_stamp, opened[accept_tag]);

  a_slot_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_fire |-> request_fresh)
  else $error("request with an expired stamp given a target slot");

  a_slot_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_fire |-> alloc_ok)
  else $error("target slot allocated with none free");

  a_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) free_fire |-> slot_valid[free_slot])
  else $error("target slot %0d freed while not in use", free_slot);

endmodule
