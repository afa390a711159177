// Probe unit model driven by the test scripts

module lnc_probe #(
    parameter int unsigned NUM_VC = lnc_pkg::NUM_VC_DEFAULT,
    parameter int unsigned NUM_RVC = lnc_pkg::NUM_RVC_DEFAULT,
    parameter int unsigned VC_DEPTH = lnc_pkg::VC_DEPTH_DEFAULT,
    parameter int unsigned RVC_DEPTH = lnc_pkg::RVC_DEPTH_DEFAULT,
    localparam int unsigned NVC = lnc_pkg::NUM_CLASSES * (NUM_VC + NUM_RVC)
) (
    input logic clk,
    input logic rst_n,
    input lnc_pkg::coord_t tile,
    input lnc_pkg::mesh_cfg_t cfg,
    lnc_fault_if.sink faults,
    lnc_circ_if.rx rx_circ[lnc_pkg::NUM_MESH_PORTS],
    lnc_circ_if.tx tx_circ[lnc_pkg::NUM_MESH_PORTS],
    lnc_probe_in_if.probe pin[lnc_pkg::NUM_PORTS],
    lnc_probe_out_if.probe pout[lnc_pkg::NUM_PORTS],
    lnc_ivc_if.mon ivc[lnc_pkg::NUM_PORTS],
    lnc_ovc_if.mon ovc[lnc_pkg::NUM_PORTS],
    output lnc_pkg::probe_events_t events
);
  import tb_circuit_pkg::*;

  // Take every circuit message and send none
  for (genvar m = 0; m < lnc_pkg::NUM_MESH_PORTS; m++) begin : g_msg
    assign rx_circ[m].ready = 1'b1;
    assign tx_circ[m].msg   = '0;
  end

  // Pass the script's controls to the datapath
  for (genvar p = 0; p < lnc_pkg::NUM_PORTS; p++) begin : g_port
    assign pin[p].peek_valid = peek_valid[p];
    assign pin[p].peek_vc = peek_vc[p];
    assign pin[p].bind_load = bind_load[p];
    assign pin[p].bind_port = bind_port[p];
    assign pin[p].bind_vc = bind_vc[p];
    assign pin[p].hold = hold[p];
    assign pin[p].release_held = release_held[p];
    assign pin[p].rewind = rewind[p];
    assign pin[p].sink_packet = sink_packet[p];
    assign pin[p].discard = discard[p];
    assign pin[p].notice_valid = notice_valid[p];
    assign pin[p].notice_vc = notice_vc[p];
    assign pin[p].notice_port = notice_port[p];
    assign pin[p].notice_head = notice_head[p];
    assign pout[p].send_valid = send_valid[p];
    assign pout[p].send_vc = send_vc[p];
    assign pout[p].send_head = send_head[p];
  end

  assign events = '0;

endmodule
