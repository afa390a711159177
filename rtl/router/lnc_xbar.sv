// Crossbar and output units

module lnc_xbar #(
    parameter int unsigned FLIT_W = lnc_pkg::FLIT_W_DEFAULT,
    parameter int unsigned NUM_VC = lnc_pkg::NUM_VC_DEFAULT,
    parameter int unsigned NUM_RVC = lnc_pkg::NUM_RVC_DEFAULT,
    parameter int unsigned VC_DEPTH = lnc_pkg::VC_DEPTH_DEFAULT,
    parameter int unsigned RVC_DEPTH = lnc_pkg::RVC_DEPTH_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    lnc_flit_if.rx in[lnc_pkg::NUM_PORTS],
    lnc_ovc_if.output_unit ovc[lnc_pkg::NUM_PORTS],
    input logic [lnc_pkg::NUM_PORTS-1:0][lnc_pkg::NUM_CLASSES*(NUM_VC+NUM_RVC)-1:0] va_vc_hot,
    input logic [lnc_pkg::NUM_PORTS-1:0][lnc_pkg::NUM_CLASSES*(NUM_VC+NUM_RVC)-1:0] st_vc_hot,
    lnc_credit_if.rx credit[lnc_pkg::NUM_PORTS],
    lnc_credit_if.tx answer[lnc_pkg::NUM_PORTS],
    input logic [lnc_pkg::NUM_MESH_PORTS-1:0] link_ready,
    lnc_flit_if.tx out[lnc_pkg::NUM_PORTS],
    lnc_probe_out_if.datapath circuit[lnc_pkg::NUM_PORTS]
);
  import lnc_pkg::*;

  logic [NUM_PORTS-1:0] in_valid;
  flit_sb_t [NUM_PORTS-1:0] in_sb;
  logic [NUM_PORTS-1:0][FLIT_W-1:0] in_data;
  logic [NUM_PORTS-1:0] ready;

  // Gather the input flits
  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_in
    assign in_valid[i] = in[i].valid;
    assign in_sb[i] = in[i].sb;
    assign in_data[i] = in[i].data;
  end

  // The local port has no link and is always ready
  assign ready = {link_ready, 1'b1};

  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_out
    lnc_xbar_out #(
        .FLIT_W   (FLIT_W),
        .NUM_VC   (NUM_VC),
        .NUM_RVC  (NUM_RVC),
        .VC_DEPTH (VC_DEPTH),
        .RVC_DEPTH(RVC_DEPTH)
    ) u_out (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_sb    (in_sb),
        .in_data  (in_data),
        .ovc      (ovc[o]),
        .va_vc_hot(va_vc_hot[o]),
        .st_vc_hot(st_vc_hot[o]),
        .credit   (credit[o]),
        .answer   (answer[o]),
        .ready    (ready[o]),
        .out      (out[o]),
        .circuit  (circuit[o])
    );
  end

endmodule
