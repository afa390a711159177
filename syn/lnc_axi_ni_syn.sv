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
  lnc_axi_ni_ports #(
      .ADDR_W(ADDR_W)
  ) u_ports (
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
      .initiator    (initiator_port),
      .target       (target_port)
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
