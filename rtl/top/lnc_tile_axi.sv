// Memory build tile

module lnc_tile_axi #(
    parameter int FLIT_W = lnc_pkg::FLIT_W_DEFAULT,
    parameter int MESH_X = lnc_pkg::MESH_X_DEFAULT,
    parameter int MESH_Y = lnc_pkg::MESH_Y_DEFAULT,
    parameter int NUM_VC = lnc_pkg::NUM_VC_DEFAULT,
    parameter int NUM_RVC = lnc_pkg::NUM_RVC_DEFAULT,
    parameter int VC_DEPTH = lnc_pkg::VC_DEPTH_DEFAULT,
    parameter int RVC_DEPTH = lnc_pkg::RVC_DEPTH_DEFAULT,
    parameter int ADDR_W = 40,
    parameter int TILE_LSB = 32,
    localparam int LINK_W = lnc_pkg::link_word_w(FLIT_W)
) (
    input logic            clk_mesh,
    input logic            rst_mesh_n,
    input logic            clk_tile,
    input logic            rst_tile_n,
    input lnc_pkg::coord_t tile,

    // Fuses, by mesh index
    input logic            fuse_tile_dead,
    input logic [3:0]      fuse_link_dead,
    input logic [3:0]      fuse_neighbor_dead,
    input logic [3:0][3:0] fuse_neighbor_link_dead,

    // Links to the neighbors, by mesh index
    input  logic [3:0]             link_rx_valid,
    input  logic [3:0][LINK_W-1:0] link_rx_word,
    output logic [3:0]             link_tx_valid,
    output logic [3:0][LINK_W-1:0] link_tx_word,

    // AXI4 slave, the tile's initiator, and master, the tile's target
    lnc_axi_if.slave  s_axi,
    lnc_axi_if.master m_axi,

    // APB slave for the tile's registers
    input  logic        s_apb_psel,
    input  logic        s_apb_penable,
    input  logic        s_apb_pwrite,
    input  logic [11:0] s_apb_paddr,
    input  logic [31:0] s_apb_pwdata,
    output logic [31:0] s_apb_prdata,
    output logic        s_apb_pready,
    output logic        s_apb_pslverr,

    output logic irq
);

  import lnc_pkg::*;

  logic mesh_rst_n;
  logic tile_rst_n;
  mesh_cfg_t cfg;
  logic router_dead;
  ni_events_t ni_events;

  lnc_flit_if #(.FLIT_W(FLIT_W)) inject ();
  lnc_flit_if #(.FLIT_W(FLIT_W)) eject ();
  lnc_credit_if inject_credit ();
  lnc_credit_if eject_credit ();

  // Router, registers and reset synchronizers
  lnc_tile_core #(
      .FLIT_W   (FLIT_W),
      .MESH_X   (MESH_X),
      .MESH_Y   (MESH_Y),
      .NUM_VC   (NUM_VC),
      .NUM_RVC  (NUM_RVC),
      .VC_DEPTH (VC_DEPTH),
      .RVC_DEPTH(RVC_DEPTH),
      .STREAM   (1'b0)
  ) u_core (
      .clk_mesh               (clk_mesh),
      .rst_mesh_n             (rst_mesh_n),
      .clk_tile               (clk_tile),
      .rst_tile_n             (rst_tile_n),
      .tile                   (tile),
      .fuse_tile_dead         (fuse_tile_dead),
      .fuse_link_dead         (fuse_link_dead),
      .fuse_neighbor_dead     (fuse_neighbor_dead),
      .fuse_neighbor_link_dead(fuse_neighbor_link_dead),
      .link_rx_valid          (link_rx_valid),
      .link_rx_word           (link_rx_word),
      .link_tx_valid          (link_tx_valid),
      .link_tx_word           (link_tx_word),
      .s_apb_psel             (s_apb_psel),
      .s_apb_penable          (s_apb_penable),
      .s_apb_pwrite           (s_apb_pwrite),
      .s_apb_paddr            (s_apb_paddr),
      .s_apb_pwdata           (s_apb_pwdata),
      .s_apb_prdata           (s_apb_prdata),
      .s_apb_pready           (s_apb_pready),
      .s_apb_pslverr          (s_apb_pslverr),
      .irq                    (irq),
      .mesh_rst_n             (mesh_rst_n),
      .tile_rst_n             (tile_rst_n),
      .inject                 (inject),
      .inject_credit          (inject_credit),
      .eject                  (eject),
      .eject_credit           (eject_credit),
      .cfg                    (cfg),
      .router_dead            (router_dead),
      .ni_events              (ni_events),
      .segment_len            (),
      .stream_status          ('0)
  );

  // Network interface
  lnc_axi_ni #(
      .FLIT_W   (FLIT_W),
      .MESH_X   (MESH_X),
      .MESH_Y   (MESH_Y),
      .NUM_VC   (NUM_VC),
      .NUM_RVC  (NUM_RVC),
      .VC_DEPTH (VC_DEPTH),
      .RVC_DEPTH(RVC_DEPTH),
      .ADDR_W   (ADDR_W),
      .TILE_LSB (TILE_LSB)
  ) u_ni (
      .clk_mesh     (clk_mesh),
      .rst_mesh_n   (mesh_rst_n),
      .clk_tile     (clk_tile),
      .rst_tile_n   (tile_rst_n),
      .tile         (tile),
      .tile_dead    (router_dead),
      .cfg          (cfg),
      .events       (ni_events),
      .s_axi        (s_axi),
      .m_axi        (m_axi),
      .inject       (inject),
      .inject_credit(inject_credit),
      .eject        (eject),
      .eject_credit (eject_credit)
  );

endmodule
