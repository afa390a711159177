// NI with flat ports for synthesis

module lnc_axi_ni_syn #(
    parameter int FLIT_W = lnc_pkg::FLIT_W_DEFAULT,
    parameter int MESH_X = lnc_pkg::MESH_X_DEFAULT,
    parameter int MESH_Y = lnc_pkg::MESH_Y_DEFAULT,
    parameter int NUM_VC = lnc_pkg::NUM_VC_DEFAULT,
    parameter int NUM_RVC = lnc_pkg::NUM_RVC_DEFAULT,
    parameter int VC_DEPTH = lnc_pkg::VC_DEPTH_DEFAULT,
    parameter int RVC_DEPTH = lnc_pkg::RVC_DEPTH_DEFAULT,
    parameter int ADDR_W = 40,
    parameter int TILE_LSB = 32,
    localparam int ID_W = lnc_ni_pkg::ID_W,
    localparam int TARGET_ID_W = lnc_ni_pkg::TARGET_ID_W,
    localparam int DATA_W = lnc_ni_pkg::DATA_W,
    localparam int STRB_W = lnc_ni_pkg::STRB_W
) (
    input  logic                clk_mesh,
    input  logic                rst_mesh_n,
    input  logic                clk_tile,
    input  logic                rst_tile_n,
    input  lnc_pkg::coord_t     tile,
    input  logic                tile_dead,
    input  lnc_pkg::mesh_cfg_t  cfg,
    output lnc_pkg::ni_events_t events,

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

    // Router local port
    output logic                              inject_valid,
    output lnc_pkg::flit_sb_t                 inject_sb,
    output logic                 [FLIT_W-1:0] inject_data,
    input  lnc_pkg::credit_msg_t              inject_credit,
    input  logic                              eject_valid,
    input  lnc_pkg::flit_sb_t                 eject_sb,
    input  logic                 [FLIT_W-1:0] eject_data,
    output lnc_pkg::credit_msg_t              eject_credit
);

  lnc_flit_if #(.FLIT_W(FLIT_W)) inject_flit ();
  lnc_credit_if inject_credit_channel ();
  lnc_flit_if #(.FLIT_W(FLIT_W)) eject_flit ();
  lnc_credit_if eject_credit_channel ();

  lnc_axi_if #(
      .ID_W  (ID_W),
      .ADDR_W(ADDR_W),
      .DATA_W(DATA_W)
  ) initiator_port ();
  lnc_axi_if #(
      .ID_W  (TARGET_ID_W),
      .ADDR_W(ADDR_W),
      .DATA_W(DATA_W)
  ) target_port ();

  // Flatten the local port
  assign inject_valid = inject_flit.valid;
  assign inject_sb = inject_flit.sb;
  assign inject_data = inject_flit.data;
  assign inject_credit_channel.msg = inject_credit;
  assign eject_flit.valid = eject_valid;
  assign eject_flit.sb = eject_sb;
  assign eject_flit.data = eject_data;
  assign eject_credit = eject_credit_channel.msg;

  // Bind the AXI ports
  lnc_axi_flat_to_if #(
      .ID_W  (ID_W),
      .ADDR_W(ADDR_W),
      .DATA_W(DATA_W)
  ) u_initiator_port (
      .awid   (s_axi_awid),
      .awaddr (s_axi_awaddr),
      .awlen  (s_axi_awlen),
      .awsize (s_axi_awsize),
      .awburst(s_axi_awburst),
      .awlock (s_axi_awlock),
      .awcache(s_axi_awcache),
      .awprot (s_axi_awprot),
      .awqos  (s_axi_awqos),
      .awvalid(s_axi_awvalid),
      .awready(s_axi_awready),
      .wdata  (s_axi_wdata),
      .wstrb  (s_axi_wstrb),
      .wlast  (s_axi_wlast),
      .wvalid (s_axi_wvalid),
      .wready (s_axi_wready),
      .bid    (s_axi_bid),
      .bresp  (s_axi_bresp),
      .bvalid (s_axi_bvalid),
      .bready (s_axi_bready),
      .arid   (s_axi_arid),
      .araddr (s_axi_araddr),
      .arlen  (s_axi_arlen),
      .arsize (s_axi_arsize),
      .arburst(s_axi_arburst),
      .arlock (s_axi_arlock),
      .arcache(s_axi_arcache),
      .arprot (s_axi_arprot),
      .arqos  (s_axi_arqos),
      .arvalid(s_axi_arvalid),
      .arready(s_axi_arready),
      .rid    (s_axi_rid),
      .rdata  (s_axi_rdata),
      .rresp  (s_axi_rresp),
      .rlast  (s_axi_rlast),
      .rvalid (s_axi_rvalid),
      .rready (s_axi_rready),
      .axi    (initiator_port)
  );

  lnc_axi_if_to_flat #(
      .ID_W  (TARGET_ID_W),
      .ADDR_W(ADDR_W),
      .DATA_W(DATA_W)
  ) u_target_port (
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awsize (m_axi_awsize),
      .awburst(m_axi_awburst),
      .awlock (m_axi_awlock),
      .awcache(m_axi_awcache),
      .awprot (m_axi_awprot),
      .awqos  (m_axi_awqos),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .arid   (m_axi_arid),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .arsize (m_axi_arsize),
      .arburst(m_axi_arburst),
      .arlock (m_axi_arlock),
      .arcache(m_axi_arcache),
      .arprot (m_axi_arprot),
      .arqos  (m_axi_arqos),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .rid    (m_axi_rid),
      .rdata  (m_axi_rdata),
      .rresp  (m_axi_rresp),
      .rlast  (m_axi_rlast),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready),
      .axi    (target_port)
  );

  lnc_axi_ni #(
      .FLIT_W(FLIT_W),
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y),
      .NUM_VC(NUM_VC),
      .NUM_RVC(NUM_RVC),
      .VC_DEPTH(VC_DEPTH),
      .RVC_DEPTH(RVC_DEPTH),
      .ADDR_W(ADDR_W),
      .TILE_LSB(TILE_LSB)
  ) u_ni (
      .clk_mesh     (clk_mesh),
      .rst_mesh_n   (rst_mesh_n),
      .clk_tile     (clk_tile),
      .rst_tile_n   (rst_tile_n),
      .tile         (tile),
      .tile_dead    (tile_dead),
      .cfg          (cfg),
      .events       (events),
      .s_axi        (initiator_port),
      .m_axi        (target_port),
      .inject       (inject_flit),
      .inject_credit(inject_credit_channel),
      .eject        (eject_flit),
      .eject_credit (eject_credit_channel)
  );

endmodule
