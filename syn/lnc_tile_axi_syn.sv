// Memory build tile with flat ports for synthesis

module lnc_tile_axi_syn #(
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

  // Bind the AXI ports
  assign initiator_port.awid = s_axi_awid;
  assign initiator_port.awaddr = s_axi_awaddr;
  assign initiator_port.awlen = s_axi_awlen;
  assign initiator_port.awsize = s_axi_awsize;
  assign initiator_port.awburst = s_axi_awburst;
  assign initiator_port.awlock = s_axi_awlock;
  assign initiator_port.awcache = s_axi_awcache;
  assign initiator_port.awprot = s_axi_awprot;
  assign initiator_port.awqos = s_axi_awqos;
  assign initiator_port.awvalid = s_axi_awvalid;
  assign initiator_port.wdata = s_axi_wdata;
  assign initiator_port.wstrb = s_axi_wstrb;
  assign initiator_port.wlast = s_axi_wlast;
  assign initiator_port.wvalid = s_axi_wvalid;
  assign initiator_port.bready = s_axi_bready;
  assign initiator_port.arid = s_axi_arid;
  assign initiator_port.araddr = s_axi_araddr;
  assign initiator_port.arlen = s_axi_arlen;
  assign initiator_port.arsize = s_axi_arsize;
  assign initiator_port.arburst = s_axi_arburst;
  assign initiator_port.arlock = s_axi_arlock;
  assign initiator_port.arcache = s_axi_arcache;
  assign initiator_port.arprot = s_axi_arprot;
  assign initiator_port.arqos = s_axi_arqos;
  assign initiator_port.arvalid = s_axi_arvalid;
  assign initiator_port.rready = s_axi_rready;
  assign s_axi_awready = initiator_port.awready;
  assign s_axi_wready = initiator_port.wready;
  assign s_axi_bid = initiator_port.bid;
  assign s_axi_bresp = initiator_port.bresp;
  assign s_axi_bvalid = initiator_port.bvalid;
  assign s_axi_arready = initiator_port.arready;
  assign s_axi_rid = initiator_port.rid;
  assign s_axi_rdata = initiator_port.rdata;
  assign s_axi_rresp = initiator_port.rresp;
  assign s_axi_rlast = initiator_port.rlast;
  assign s_axi_rvalid = initiator_port.rvalid;

  assign target_port.awready = m_axi_awready;
  assign target_port.wready = m_axi_wready;
  assign target_port.bid = m_axi_bid;
  assign target_port.bresp = m_axi_bresp;
  assign target_port.bvalid = m_axi_bvalid;
  assign target_port.arready = m_axi_arready;
  assign target_port.rid = m_axi_rid;
  assign target_port.rdata = m_axi_rdata;
  assign target_port.rresp = m_axi_rresp;
  assign target_port.rlast = m_axi_rlast;
  assign target_port.rvalid = m_axi_rvalid;
  assign m_axi_awid = target_port.awid;
  assign m_axi_awaddr = target_port.awaddr;
  assign m_axi_awlen = target_port.awlen;
  assign m_axi_awsize = target_port.awsize;
  assign m_axi_awburst = target_port.awburst;
  assign m_axi_awlock = target_port.awlock;
  assign m_axi_awcache = target_port.awcache;
  assign m_axi_awprot = target_port.awprot;
  assign m_axi_awqos = target_port.awqos;
  assign m_axi_awvalid = target_port.awvalid;
  assign m_axi_wdata = target_port.wdata;
  assign m_axi_wstrb = target_port.wstrb;
  assign m_axi_wlast = target_port.wlast;
  assign m_axi_wvalid = target_port.wvalid;
  assign m_axi_bready = target_port.bready;
  assign m_axi_arid = target_port.arid;
  assign m_axi_araddr = target_port.araddr;
  assign m_axi_arlen = target_port.arlen;
  assign m_axi_arsize = target_port.arsize;
  assign m_axi_arburst = target_port.arburst;
  assign m_axi_arlock = target_port.arlock;
  assign m_axi_arcache = target_port.arcache;
  assign m_axi_arprot = target_port.arprot;
  assign m_axi_arqos = target_port.arqos;
  assign m_axi_arvalid = target_port.arvalid;
  assign m_axi_rready = target_port.rready;

  lnc_tile_axi #(
      .FLIT_W   (FLIT_W),
      .MESH_X   (MESH_X),
      .MESH_Y   (MESH_Y),
      .NUM_VC   (NUM_VC),
      .NUM_RVC  (NUM_RVC),
      .VC_DEPTH (VC_DEPTH),
      .RVC_DEPTH(RVC_DEPTH),
      .ADDR_W   (ADDR_W),
      .TILE_LSB (TILE_LSB)
  ) u_tile (
      .clk_mesh(clk_mesh),
      .rst_mesh_n(rst_mesh_n),
      .clk_tile(clk_tile),
      .rst_tile_n(rst_tile_n),
      .tile(tile),
      .fuse_tile_dead(fuse_tile_dead),
      .fuse_link_dead(fuse_link_dead),
      .fuse_neighbor_dead(fuse_neighbor_dead),
      .fuse_neighbor_link_dead(fuse_neighbor_link_dead),
      .link_rx_valid(link_rx_valid),
      .link_rx_word(link_rx_word),
      .link_tx_valid(link_tx_valid),
      .link_tx_word(link_tx_word),
      .s_axi(initiator_port),
      .m_axi(target_port),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .irq(irq)
  );

endmodule
