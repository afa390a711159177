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
    localparam int LINK_W = lnc_pkg::link_word_w(FLIT_W),
    localparam int ID_W = lnc_ni_pkg::ID_W,
    localparam int TARGET_ID_W = lnc_ni_pkg::TARGET_ID_W,
    localparam int DATA_W = lnc_ni_pkg::DATA_W,
    localparam int STRB_W = lnc_ni_pkg::STRB_W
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

    // AXI4 slave, the tile's initiator
    input  logic [  ID_W-1:0] s_axi_awid,
    input  logic [ADDR_W-1:0] s_axi_awaddr,
    input  logic [       7:0] s_axi_awlen,
    input  logic [       2:0] s_axi_awsize,
    input  logic [       1:0] s_axi_awburst,
    input  logic              s_axi_awlock,
    input  logic [       3:0] s_axi_awcache,
    input  logic [       2:0] s_axi_awprot,
    input  logic [       3:0] s_axi_awqos,
    input  logic              s_axi_awvalid,
    output logic              s_axi_awready,
    input  logic [DATA_W-1:0] s_axi_wdata,
    input  logic [STRB_W-1:0] s_axi_wstrb,
    input  logic              s_axi_wlast,
    input  logic              s_axi_wvalid,
    output logic              s_axi_wready,
    output logic [  ID_W-1:0] s_axi_bid,
    output logic [       1:0] s_axi_bresp,
    output logic              s_axi_bvalid,
    input  logic              s_axi_bready,
    input  logic [  ID_W-1:0] s_axi_arid,
    input  logic [ADDR_W-1:0] s_axi_araddr,
    input  logic [       7:0] s_axi_arlen,
    input  logic [       2:0] s_axi_arsize,
    input  logic [       1:0] s_axi_arburst,
    input  logic              s_axi_arlock,
    input  logic [       3:0] s_axi_arcache,
    input  logic [       2:0] s_axi_arprot,
    input  logic [       3:0] s_axi_arqos,
    input  logic              s_axi_arvalid,
    output logic              s_axi_arready,
    output logic [  ID_W-1:0] s_axi_rid,
    output logic [DATA_W-1:0] s_axi_rdata,
    output logic [       1:0] s_axi_rresp,
    output logic              s_axi_rlast,
    output logic              s_axi_rvalid,
    input  logic              s_axi_rready,

    // AXI4 master, the tile's target
    output logic [TARGET_ID_W-1:0] m_axi_awid,
    output logic [     ADDR_W-1:0] m_axi_awaddr,
    output logic [            7:0] m_axi_awlen,
    output logic [            2:0] m_axi_awsize,
    output logic [            1:0] m_axi_awburst,
    output logic                   m_axi_awlock,
    output logic [            3:0] m_axi_awcache,
    output logic [            2:0] m_axi_awprot,
    output logic [            3:0] m_axi_awqos,
    output logic                   m_axi_awvalid,
    input  logic                   m_axi_awready,
    output logic [     DATA_W-1:0] m_axi_wdata,
    output logic [     STRB_W-1:0] m_axi_wstrb,
    output logic                   m_axi_wlast,
    output logic                   m_axi_wvalid,
    input  logic                   m_axi_wready,
    input  logic [TARGET_ID_W-1:0] m_axi_bid,
    input  logic [            1:0] m_axi_bresp,
    input  logic                   m_axi_bvalid,
    output logic                   m_axi_bready,
    output logic [TARGET_ID_W-1:0] m_axi_arid,
    output logic [     ADDR_W-1:0] m_axi_araddr,
    output logic [            7:0] m_axi_arlen,
    output logic [            2:0] m_axi_arsize,
    output logic [            1:0] m_axi_arburst,
    output logic                   m_axi_arlock,
    output logic [            3:0] m_axi_arcache,
    output logic [            2:0] m_axi_arprot,
    output logic [            3:0] m_axi_arqos,
    output logic                   m_axi_arvalid,
    input  logic                   m_axi_arready,
    input  logic [TARGET_ID_W-1:0] m_axi_rid,
    input  logic [     DATA_W-1:0] m_axi_rdata,
    input  logic [            1:0] m_axi_rresp,
    input  logic                   m_axi_rlast,
    input  logic                   m_axi_rvalid,
    output logic                   m_axi_rready,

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

  localparam int SPARES_W = 3;
  localparam int RETIRED_W = 8;
  localparam int PORT_VCS = NUM_CLASSES * (NUM_VC + NUM_RVC);

  logic mesh_rst_n;
  logic tile_rst_n;
  fault_map_t fault_map;
  logic router_dead;
  router_events_t router_events;
  ni_events_t ni_events;
  logic [NUM_MESH_PORTS-1:0] soft_link_dead;
  logic [NUM_PORTS-1:0] port_failed;
  logic [NUM_PORTS-1:0][SPARES_W-1:0] spares_free;
  logic [NUM_PORTS-1:0][RETIRED_W-1:0] retired;
  logic [NUM_PORTS-1:0][PORT_VCS-1:0][DEPTH_W-1:0] vc_depths;

  lnc_flit_if #(.FLIT_W(FLIT_W)) inject ();
  lnc_flit_if #(.FLIT_W(FLIT_W)) eject ();
  lnc_credit_if inject_credit ();
  lnc_credit_if eject_credit ();
  lnc_cfg_if cfg_bus ();

  // Synchronize resets in their domains
  lnc_reset_sync u_mesh_reset (
      .clk     (clk_mesh),
      .rst_in_n(rst_mesh_n),
      .rst_n   (mesh_rst_n)
  );

  lnc_reset_sync u_tile_reset (
      .clk     (clk_tile),
      .rst_in_n(rst_tile_n),
      .rst_n   (tile_rst_n)
  );

  // Router
  // The link layer's own status is already part of the fault map.
  lnc_router #(
      .FLIT_W   (FLIT_W),
      .NUM_VC   (NUM_VC),
      .NUM_RVC  (NUM_RVC),
      .VC_DEPTH (VC_DEPTH),
      .RVC_DEPTH(RVC_DEPTH)
  ) u_router (
      .clk                    (clk_mesh),
      .rst_n                  (mesh_rst_n),
      .tile                   (tile),
      .cfg                    (cfg_bus.cfg),
      .fuse_tile_dead         (fuse_tile_dead),
      .fuse_link_dead         (fuse_link_dead),
      .fuse_neighbor_dead     (fuse_neighbor_dead),
      .fuse_neighbor_link_dead(fuse_neighbor_link_dead),
      .soft_link_dead         (soft_link_dead),
      .fault_map              (fault_map),
      .router_dead            (router_dead),
      .events                 (router_events),
      .link_dead              (),
      .slot_spares_free       (spares_free),
      .slot_retired           (retired),
      .slot_port_failed       (port_failed),
      .vc_depths              (vc_depths),
      .link_rx_valid          (link_rx_valid),
      .link_rx_word           (link_rx_word),
      .link_tx_valid          (link_tx_valid),
      .link_tx_word           (link_tx_word),
      .inject                 (inject),
      .inject_credit          (inject_credit),
      .eject                  (eject),
      .eject_credit           (eject_credit)
  );

  assign cfg_bus.events = router_events;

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
      .cfg          (cfg_bus.cfg),
      .events       (ni_events),
      .s_axi_awid   (s_axi_awid),
      .s_axi_awaddr (s_axi_awaddr),
      .s_axi_awlen  (s_axi_awlen),
      .s_axi_awsize (s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awlock (s_axi_awlock),
      .s_axi_awcache(s_axi_awcache),
      .s_axi_awprot (s_axi_awprot),
      .s_axi_awqos  (s_axi_awqos),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata  (s_axi_wdata),
      .s_axi_wstrb  (s_axi_wstrb),
      .s_axi_wlast  (s_axi_wlast),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (s_axi_wready),
      .s_axi_bid    (s_axi_bid),
      .s_axi_bresp  (s_axi_bresp),
      .s_axi_bvalid (s_axi_bvalid),
      .s_axi_bready (s_axi_bready),
      .s_axi_arid   (s_axi_arid),
      .s_axi_araddr (s_axi_araddr),
      .s_axi_arlen  (s_axi_arlen),
      .s_axi_arsize (s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arlock (s_axi_arlock),
      .s_axi_arcache(s_axi_arcache),
      .s_axi_arprot (s_axi_arprot),
      .s_axi_arqos  (s_axi_arqos),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid    (s_axi_rid),
      .s_axi_rdata  (s_axi_rdata),
      .s_axi_rresp  (s_axi_rresp),
      .s_axi_rlast  (s_axi_rlast),
      .s_axi_rvalid (s_axi_rvalid),
      .s_axi_rready (s_axi_rready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock (m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awqos  (m_axi_awqos),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock (m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arqos  (m_axi_arqos),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .inject       (inject),
      .inject_credit(inject_credit),
      .eject        (eject),
      .eject_credit (eject_credit)
  );

  // Registers
  lnc_regs #(
      .MESH_X   (MESH_X),
      .MESH_Y   (MESH_Y),
      .FLIT_W   (FLIT_W),
      .NUM_VC   (NUM_VC),
      .NUM_RVC  (NUM_RVC),
      .VC_DEPTH (VC_DEPTH),
      .RVC_DEPTH(RVC_DEPTH),
      .STREAM   (1'b0),
      .SPARES_W (SPARES_W),
      .RETIRED_W(RETIRED_W)
  ) u_regs (
      .clk_tile        (clk_tile),
      .rst_tile_n      (tile_rst_n),
      .s_apb_psel      (s_apb_psel),
      .s_apb_penable   (s_apb_penable),
      .s_apb_pwrite    (s_apb_pwrite),
      .s_apb_paddr     (s_apb_paddr),
      .s_apb_pwdata    (s_apb_pwdata),
      .s_apb_prdata    (s_apb_prdata),
      .s_apb_pready    (s_apb_pready),
      .s_apb_pslverr   (s_apb_pslverr),
      .irq             (irq),
      .clk_mesh        (clk_mesh),
      .rst_mesh_n      (mesh_rst_n),
      .tile            (tile),
      .cfg_bus         (cfg_bus),
      .ni_events       (ni_events),
      .fault_map       (fault_map),
      .router_dead     (router_dead),
      .soft_link_dead  (soft_link_dead),
      .slot_spares_free(spares_free),
      .slot_retired    (retired),
      .slot_port_failed(port_failed),
      .vc_depths       (vc_depths)
  );

endmodule
