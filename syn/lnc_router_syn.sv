// Router with flat ports for synthesis

module lnc_router_syn #(
    parameter int unsigned FLIT_W = lnc_pkg::FLIT_W_DEFAULT,
    parameter int unsigned NUM_VC = lnc_pkg::NUM_VC_DEFAULT,
    parameter int unsigned NUM_RVC = lnc_pkg::NUM_RVC_DEFAULT,
    parameter int unsigned VC_DEPTH = lnc_pkg::VC_DEPTH_DEFAULT,
    parameter int unsigned RVC_DEPTH = lnc_pkg::RVC_DEPTH_DEFAULT,
    localparam int unsigned LINK_W = lnc_pkg::link_word_w(FLIT_W),
    localparam int unsigned NVC = lnc_pkg::NUM_CLASSES * (NUM_VC + NUM_RVC)
) (
    input logic clk,
    input logic rst_n,
    input lnc_pkg::coord_t tile,
    input lnc_pkg::mesh_cfg_t cfg,
    input logic fuse_tile_dead,
    input logic [3:0] fuse_link_dead,
    input logic [3:0] fuse_neighbor_dead,
    input logic [3:0][3:0] fuse_neighbor_link_dead,
    input logic [3:0] soft_link_dead,
    output lnc_pkg::fault_map_t fault_map,
    output logic router_dead,
    output lnc_pkg::router_events_t events,
    output logic [3:0] link_dead,
    output logic [lnc_pkg::NUM_PORTS-1:0][2:0] slot_spares_free,
    output logic [lnc_pkg::NUM_PORTS-1:0][7:0] slot_retired,
    output logic [lnc_pkg::NUM_PORTS-1:0] slot_port_failed,
    output logic [lnc_pkg::NUM_PORTS-1:0][NVC-1:0][lnc_pkg::DEPTH_W-1:0] vc_depths,
    input logic [3:0] link_rx_valid,
    input logic [3:0][LINK_W-1:0] link_rx_word,
    output logic [3:0] link_tx_valid,
    output logic [3:0][LINK_W-1:0] link_tx_word,
    input logic inject_valid,
    input lnc_pkg::flit_sb_t inject_sb,
    input logic [FLIT_W-1:0] inject_data,
    output lnc_pkg::credit_msg_t inject_credit,
    output logic eject_valid,
    output lnc_pkg::flit_sb_t eject_sb,
    output logic [FLIT_W-1:0] eject_data,
    input lnc_pkg::credit_msg_t eject_credit
);

  lnc_flit_if #(.FLIT_W(FLIT_W)) inject_flit ();
  lnc_credit_if inject_credit_channel ();
  lnc_flit_if #(.FLIT_W(FLIT_W)) eject_flit ();
  lnc_credit_if eject_credit_channel ();

  // Flatten the local port
  assign inject_flit.valid = inject_valid;
  assign inject_flit.sb = inject_sb;
  assign inject_flit.data = inject_data;
  assign inject_credit = inject_credit_channel.msg;
  assign eject_valid = eject_flit.valid;
  assign eject_sb = eject_flit.sb;
  assign eject_data = eject_flit.data;
  assign eject_credit_channel.msg = eject_credit;

  lnc_router #(
      .FLIT_W   (FLIT_W),
      .NUM_VC   (NUM_VC),
      .NUM_RVC  (NUM_RVC),
      .VC_DEPTH (VC_DEPTH),
      .RVC_DEPTH(RVC_DEPTH)
  ) u_router (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .tile                   (tile),
      .cfg                    (cfg),
      .fuse_tile_dead         (fuse_tile_dead),
      .fuse_link_dead         (fuse_link_dead),
      .fuse_neighbor_dead     (fuse_neighbor_dead),
      .fuse_neighbor_link_dead(fuse_neighbor_link_dead),
      .soft_link_dead         (soft_link_dead),
      .fault_map              (fault_map),
      .router_dead            (router_dead),
      .events                 (events),
      .link_dead              (link_dead),
      .slot_spares_free       (slot_spares_free),
      .slot_retired           (slot_retired),
      .slot_port_failed       (slot_port_failed),
      .vc_depths              (vc_depths),
      .link_rx_valid          (link_rx_valid),
      .link_rx_word           (link_rx_word),
      .link_tx_valid          (link_tx_valid),
      .link_tx_word           (link_tx_word),
      .inject                 (inject_flit),
      .inject_credit          (inject_credit_channel),
      .eject                  (eject_flit),
      .eject_credit           (eject_credit_channel)
  );

endmodule
