// Circuit message flag checker

module lnc_probe_flags_chk #(
    parameter int unsigned NUM_RVC = lnc_pkg::NUM_RVC_DEFAULT,
    localparam int unsigned NRV = lnc_pkg::NUM_CLASSES * NUM_RVC,
    localparam int unsigned NREC_IN = lnc_pkg::NUM_MESH_PORTS * NRV * lnc_probe_pkg::CIRCUIT_TAGS,
    localparam int unsigned NOVC = lnc_pkg::NUM_PORTS * NRV * lnc_probe_pkg::CIRCUIT_TAGS
) (
    input logic clk,
    input logic rst_n,
    input logic [NREC_IN-1:0] probe_arrive,
    input logic [NREC_IN-1:0] abort_arrive,
    input logic [NOVC-1:0] ack_arrive,
    input logic [NOVC-1:0] term_arrive,
    input logic [NOVC-1:0][lnc_probe_pkg::ACK_COUNT_W-1:0] ack_count
);
  // One link brings one message per cycle, so one entry of a port sees at most one
  for (genvar r = 0; r < NREC_IN; r++) begin : g_record
    a_one_arrival :
    assert property (@(posedge clk) disable iff (!rst_n) !(probe_arrive[r] && abort_arrive[r]))
    else $error("probe and ABORT for record %0d in one cycle", r);
  end

  for (genvar e = 0; e < NOVC; e++) begin : g_entry
    a_one_message :
    assert property (@(posedge clk) disable iff (!rst_n) !(ack_arrive[e] && term_arrive[e]))
    else $error("ACK and a final message for entry %0d in one cycle", e);

    a_ack_count_room :
    assert property (@(posedge clk) disable iff (!rst_n) ack_arrive[e] |-> ack_count[e] != '1)
    else $error("ACK count of entry %0d would wrap", e);
  end
endmodule
