// Crossbar with flat ports

module lnc_xbar_flat
  import lnc_pkg::*;
#(
    parameter int unsigned FLIT_W = FLIT_W_DEFAULT,
    parameter int unsigned NUM_VC = NUM_VC_DEFAULT,
    parameter int unsigned NUM_RVC = NUM_RVC_DEFAULT,
    parameter int unsigned VC_DEPTH = VC_DEPTH_DEFAULT,
    parameter int unsigned RVC_DEPTH = RVC_DEPTH_DEFAULT,
    localparam int unsigned NVC = NUM_CLASSES * (NUM_VC + NUM_RVC)
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic        [     NUM_PORTS-1:0]              in_valid,
    input  flit_sb_t    [     NUM_PORTS-1:0]              in_sb,
    input  logic        [     NUM_PORTS-1:0][FLIT_W-1:0]  in_data,
    output logic        [     NUM_PORTS-1:0][   NVC-1:0]  vc_free,
    output logic        [     NUM_PORTS-1:0][   NVC-1:0]  credit_ok,
    output logic        [     NUM_PORTS-1:0]              port_ready,
    input  logic        [     NUM_PORTS-1:0]              va_valid,
    input  logic        [     NUM_PORTS-1:0][  VC_W-1:0]  va_vc,
    input  logic        [     NUM_PORTS-1:0]              st_valid,
    input  port_e       [     NUM_PORTS-1:0]              st_in_port,
    input  logic        [     NUM_PORTS-1:0][  VC_W-1:0]  st_vc,
    input  logic        [     NUM_PORTS-1:0]              st_tail,
    input  logic        [     NUM_PORTS-1:0][   NVC-1:0]  release_hot,
    input  logic        [     NUM_PORTS-1:0][   NVC-1:0]  va_vc_hot,
    input  logic        [     NUM_PORTS-1:0][   NVC-1:0]  st_vc_hot,
    input  credit_msg_t [     NUM_PORTS-1:0]              credit_msg,
    input  logic        [NUM_MESH_PORTS-1:0]              link_ready,
    output logic        [     NUM_PORTS-1:0]              out_valid,
    output flit_sb_t    [     NUM_PORTS-1:0]              out_sb,
    output logic        [     NUM_PORTS-1:0][FLIT_W-1:0]  out_data,
    input  logic        [     NUM_PORTS-1:0]              send_valid,
    input  logic        [     NUM_PORTS-1:0][  VC_W-1:0]  send_vc,
    input  head_t       [     NUM_PORTS-1:0]              send_head,
    output logic        [     NUM_PORTS-1:0]              send_ready,
    output logic        [     NUM_PORTS-1:0][   NVC-1:0]  credit_full
);

  lnc_flit_if #(.FLIT_W(FLIT_W)) in_if[NUM_PORTS] ();
  lnc_ovc_if #(.NVC(NVC)) ovc_if[NUM_PORTS] ();
  lnc_credit_if credit_if[NUM_PORTS] ();
  lnc_flit_if #(.FLIT_W(FLIT_W)) out_if[NUM_PORTS] ();
  lnc_probe_out_if #(.NVC(NVC)) circuit_if[NUM_PORTS] ();

  // Connect each port
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign in_if[p].valid = in_valid[p];
    assign in_if[p].sb = in_sb[p];
    assign in_if[p].data = in_data[p];

    assign vc_free[p] = ovc_if[p].vc_free;
    assign credit_ok[p] = ovc_if[p].credit_ok;
    assign port_ready[p] = ovc_if[p].port_ready;
    assign ovc_if[p].va_valid = va_valid[p];
    assign ovc_if[p].va_vc = va_vc[p];
    assign ovc_if[p].st_valid = st_valid[p];
    assign ovc_if[p].st_in_port = st_in_port[p];
    assign ovc_if[p].st_vc = st_vc[p];
    assign ovc_if[p].st_tail = st_tail[p];
    assign ovc_if[p].release_hot = release_hot[p];

    assign credit_if[p].msg = credit_msg[p];

    assign out_valid[p] = out_if[p].valid;
    assign out_sb[p] = out_if[p].sb;
    assign out_data[p] = out_if[p].data;

    assign circuit_if[p].send_valid = send_valid[p];
    assign circuit_if[p].send_vc = send_vc[p];
    assign circuit_if[p].send_head = send_head[p];
    assign send_ready[p] = circuit_if[p].send_ready;
    assign credit_full[p] = circuit_if[p].credit_full;
  end

  lnc_xbar #(
      .FLIT_W   (FLIT_W),
      .NUM_VC   (NUM_VC),
      .NUM_RVC  (NUM_RVC),
      .VC_DEPTH (VC_DEPTH),
      .RVC_DEPTH(RVC_DEPTH)
  ) u_xbar (
      .clk       (clk),
      .rst_n     (rst_n),
      .in        (in_if),
      .ovc       (ovc_if),
      .va_vc_hot (va_vc_hot),
      .st_vc_hot (st_vc_hot),
      .credit    (credit_if),
      .link_ready(link_ready),
      .out       (out_if),
      .circuit   (circuit_if)
  );

endmodule
