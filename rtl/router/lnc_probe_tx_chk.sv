// Probe unit queue checker

module lnc_probe_tx_chk #(
    parameter int unsigned NUM_RVC = lnc_pkg::NUM_RVC_DEFAULT,
    parameter int unsigned TXQ_DEPTH = 4,
    localparam int unsigned NRV = lnc_pkg::NUM_CLASSES * NUM_RVC,
    localparam int unsigned TXQ_COUNT_W = $clog2(TXQ_DEPTH + 1),
    localparam int unsigned PROBEQ_COUNT_W = $clog2(NRV + 1)
) (
    // A checker reads only the fields and bits that its rules need.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic rst_n,
    input logic fire,
    input lnc_probe_pkg::decision_t decision,
    input logic [lnc_pkg::NUM_MESH_PORTS-1:0] own_dead,
    input logic [lnc_pkg::NUM_MESH_PORTS-1:0][TXQ_COUNT_W-1:0] txq_count,
    input logic [lnc_pkg::NUM_MESH_PORTS-1:0] send_valid,
    input logic [lnc_pkg::NUM_MESH_PORTS-1:0][PROBEQ_COUNT_W-1:0] probeq_count
    /* verilator lint_on UNUSEDSIGNAL */
);
  for (genvar m = 0; m < lnc_pkg::NUM_MESH_PORTS; m++) begin : g_port
    a_txq_bound :
    assert property (@(posedge clk) disable iff (!rst_n) txq_count[m] <= TXQ_COUNT_W'(TXQ_DEPTH))
    else $error("message queue %0d holds %0d messages", m, txq_count[m]);

    // Each queued probe holds its own output VC, so the queue never fills past NRV
    a_probeq_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        fire && decision.probe && decision.probe_mesh == 2'(m) && !own_dead[m]
          |-> probeq_count[m] < PROBEQ_COUNT_W'(NRV))
    else $error("probe queue %0d full at a push", m);

    a_probeq_dead :
    assert property (@(posedge clk) disable iff (!rst_n) own_dead[m] |=> !send_valid[m])
    else $error("probe offered on dead port %0d", m);
  end
endmodule
