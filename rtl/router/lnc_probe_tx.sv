// Message and probe queues of the probe unit

module lnc_probe_tx #(
    parameter int unsigned NUM_RVC = lnc_pkg::NUM_RVC_DEFAULT,
    parameter int unsigned TXQ_DEPTH = 4,
    localparam int unsigned NRV = lnc_pkg::NUM_CLASSES * NUM_RVC,
    localparam int unsigned TXQ_COUNT_W = $clog2(TXQ_DEPTH + 1),
    localparam int unsigned PROBEQ_COUNT_W = $clog2(NRV + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic fire,
    // Only the message and probe fields of a decision are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input lnc_probe_pkg::decision_t decision,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [lnc_pkg::NUM_MESH_PORTS-1:0] own_dead,

    // Circuit messages toward every mesh port
    input logic [lnc_pkg::NUM_MESH_PORTS-1:0] tx_ready,
    output lnc_pkg::circ_msg_t [lnc_pkg::NUM_MESH_PORTS-1:0] tx_msg,
    output logic [lnc_pkg::NUM_MESH_PORTS-1:0][TXQ_COUNT_W-1:0] txq_count,

    // Probes toward every mesh output
    input logic [lnc_pkg::NUM_MESH_PORTS-1:0] send_ready,
    output logic [lnc_pkg::NUM_MESH_PORTS-1:0] send_valid,
    output logic [lnc_pkg::NUM_MESH_PORTS-1:0][lnc_pkg::VC_W-1:0] send_vc,
    output lnc_pkg::head_t [lnc_pkg::NUM_MESH_PORTS-1:0] send_head,
    output logic [lnc_pkg::NUM_MESH_PORTS-1:0][PROBEQ_COUNT_W-1:0] probeq_count
);
  import lnc_pkg::*;
  import lnc_probe_pkg::*;

  for (genvar m = 0; m < NUM_MESH_PORTS; m++) begin : g_port
    logic up_here;
    logic forward_here;
    logic first_valid;
    circ_msg_t first_msg;
    logic second_valid;
    circ_msg_t second_msg;
    logic head_valid;
    circ_msg_t head_msg;
    logic probe_push;
    logic [VC_W+HEAD_W-1:0] probe_out;

    // Queue at most three messages of one step, upstream ones first
    assign up_here = fire && decision.up_mesh == 2'(m);
    assign forward_here = fire && decision.forward && decision.forward_mesh == 2'(m);
    assign first_valid = (up_here && decision.up_first) || forward_here;
    assign first_msg = (up_here && decision.up_first) ? decision.up_first_msg
                                                      : decision.forward_msg;
    assign second_valid = up_here && decision.up_second;
    assign second_msg = decision.up_second_msg;

    lnc_probe_fifo #(
        .WIDTH($bits(circ_msg_t)),
        .DEPTH(TXQ_DEPTH)
    ) u_txq (
        .clk        (clk),
        .rst_n      (rst_n),
        .flush      (1'b0),
        .push_first (first_valid),
        .data_first (first_msg),
        .push_second(second_valid),
        .data_second(second_msg),
        .pop        (tx_ready[m]),
        .valid      (head_valid),
        .data       (head_msg),
        .count      (txq_count[m])
    );

    assign tx_msg[m]  = head_valid ? head_msg : circ_msg_t'('0);

    // Queue probes per output; each holds its own output VC, so NRV entries suffice
    assign probe_push = fire && decision.probe && decision.probe_mesh == 2'(m);

    lnc_probe_fifo #(
        .WIDTH(VC_W + HEAD_W),
        .DEPTH(NRV)
    ) u_probeq (
        .clk        (clk),
        .rst_n      (rst_n),
        .flush      (own_dead[m]),
        .push_first (probe_push && !own_dead[m]),
        .data_first ({decision.probe_vc, decision.probe_head}),
        .push_second(1'b0),
        .data_second('0),
        .pop        (send_ready[m]),
        .valid      (send_valid[m]),
        .data       (probe_out),
        .count      (probeq_count[m])
    );

    assign send_vc[m]   = probe_out[VC_W+HEAD_W-1:HEAD_W];
    assign send_head[m] = head_t'(probe_out[HEAD_W-1:0]);
  end

endmodule
