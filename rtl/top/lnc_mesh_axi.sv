// Memory build mesh

module lnc_mesh_axi #(
    parameter int MESH_X = lnc_pkg::MESH_X_DEFAULT,
    parameter int MESH_Y = lnc_pkg::MESH_Y_DEFAULT,
    parameter int FLIT_W = lnc_pkg::FLIT_W_DEFAULT,
    parameter int NUM_VC = lnc_pkg::NUM_VC_DEFAULT,
    parameter int NUM_RVC = lnc_pkg::NUM_RVC_DEFAULT,
    parameter int VC_DEPTH = lnc_pkg::VC_DEPTH_DEFAULT,
    parameter int RVC_DEPTH = lnc_pkg::RVC_DEPTH_DEFAULT,
    parameter int ADDR_W = 40,
    parameter int TILE_LSB = 32,
    localparam int NT = MESH_X * MESH_Y,
    localparam int H_LINKS = (MESH_X - 1) * MESH_Y,
    localparam int V_LINKS = MESH_X * (MESH_Y - 1),
    localparam int ID_W = lnc_ni_pkg::ID_W,
    localparam int TARGET_ID_W = lnc_ni_pkg::TARGET_ID_W,
    localparam int DATA_W = lnc_ni_pkg::DATA_W,
    localparam int STRB_W = lnc_ni_pkg::STRB_W
) (
    input logic          clk_mesh,
    input logic          rst_mesh_n,
    input logic [NT-1:0] clk_tile,
    input logic [NT-1:0] rst_tile_n,

    // AXI4 slaves, the tiles' initiators
    input logic [NT-1:0][ID_W-1:0] s_axi_awid,
    input logic [NT-1:0][ADDR_W-1:0] s_axi_awaddr,
    input logic [NT-1:0][7:0] s_axi_awlen,
    input logic [NT-1:0][2:0] s_axi_awsize,
    input logic [NT-1:0][1:0] s_axi_awburst,
    input logic [NT-1:0] s_axi_awlock,
    input logic [NT-1:0][3:0] s_axi_awcache,
    input logic [NT-1:0][2:0] s_axi_awprot,
    input logic [NT-1:0][3:0] s_axi_awqos,
    input logic [NT-1:0] s_axi_awvalid,
    output logic [NT-1:0] s_axi_awready,
    input logic [NT-1:0][DATA_W-1:0] s_axi_wdata,
    input logic [NT-1:0][STRB_W-1:0] s_axi_wstrb,
    input logic [NT-1:0] s_axi_wlast,
    input logic [NT-1:0] s_axi_wvalid,
    output logic [NT-1:0] s_axi_wready,
    output logic [NT-1:0][ID_W-1:0] s_axi_bid,
    output logic [NT-1:0][1:0] s_axi_bresp,
    output logic [NT-1:0] s_axi_bvalid,
    input logic [NT-1:0] s_axi_bready,
    input logic [NT-1:0][ID_W-1:0] s_axi_arid,
    input logic [NT-1:0][ADDR_W-1:0] s_axi_araddr,
    input logic [NT-1:0][7:0] s_axi_arlen,
    input logic [NT-1:0][2:0] s_axi_arsize,
    input logic [NT-1:0][1:0] s_axi_arburst,
    input logic [NT-1:0] s_axi_arlock,
    input logic [NT-1:0][3:0] s_axi_arcache,
    input logic [NT-1:0][2:0] s_axi_arprot,
    input logic [NT-1:0][3:0] s_axi_arqos,
    input logic [NT-1:0] s_axi_arvalid,
    output logic [NT-1:0] s_axi_arready,
    output logic [NT-1:0][ID_W-1:0] s_axi_rid,
    output logic [NT-1:0][DATA_W-1:0] s_axi_rdata,
    output logic [NT-1:0][1:0] s_axi_rresp,
    output logic [NT-1:0] s_axi_rlast,
    output logic [NT-1:0] s_axi_rvalid,
    input logic [NT-1:0] s_axi_rready,

    // AXI4 masters, the tiles' targets
    output logic [NT-1:0][TARGET_ID_W-1:0] m_axi_awid,
    output logic [NT-1:0][ADDR_W-1:0] m_axi_awaddr,
    output logic [NT-1:0][7:0] m_axi_awlen,
    output logic [NT-1:0][2:0] m_axi_awsize,
    output logic [NT-1:0][1:0] m_axi_awburst,
    output logic [NT-1:0] m_axi_awlock,
    output logic [NT-1:0][3:0] m_axi_awcache,
    output logic [NT-1:0][2:0] m_axi_awprot,
    output logic [NT-1:0][3:0] m_axi_awqos,
    output logic [NT-1:0] m_axi_awvalid,
    input logic [NT-1:0] m_axi_awready,
    output logic [NT-1:0][DATA_W-1:0] m_axi_wdata,
    output logic [NT-1:0][STRB_W-1:0] m_axi_wstrb,
    output logic [NT-1:0] m_axi_wlast,
    output logic [NT-1:0] m_axi_wvalid,
    input logic [NT-1:0] m_axi_wready,
    input logic [NT-1:0][TARGET_ID_W-1:0] m_axi_bid,
    input logic [NT-1:0][1:0] m_axi_bresp,
    input logic [NT-1:0] m_axi_bvalid,
    output logic [NT-1:0] m_axi_bready,
    output logic [NT-1:0][TARGET_ID_W-1:0] m_axi_arid,
    output logic [NT-1:0][ADDR_W-1:0] m_axi_araddr,
    output logic [NT-1:0][7:0] m_axi_arlen,
    output logic [NT-1:0][2:0] m_axi_arsize,
    output logic [NT-1:0][1:0] m_axi_arburst,
    output logic [NT-1:0] m_axi_arlock,
    output logic [NT-1:0][3:0] m_axi_arcache,
    output logic [NT-1:0][2:0] m_axi_arprot,
    output logic [NT-1:0][3:0] m_axi_arqos,
    output logic [NT-1:0] m_axi_arvalid,
    input logic [NT-1:0] m_axi_arready,
    input logic [NT-1:0][TARGET_ID_W-1:0] m_axi_rid,
    input logic [NT-1:0][DATA_W-1:0] m_axi_rdata,
    input logic [NT-1:0][1:0] m_axi_rresp,
    input logic [NT-1:0] m_axi_rlast,
    input logic [NT-1:0] m_axi_rvalid,
    output logic [NT-1:0] m_axi_rready,

    // APB slaves for the tiles' registers
    input logic [NT-1:0] s_apb_psel,
    input logic [NT-1:0] s_apb_penable,
    input logic [NT-1:0] s_apb_pwrite,
    input logic [NT-1:0][11:0] s_apb_paddr,
    input logic [NT-1:0][31:0] s_apb_pwdata,
    output logic [NT-1:0][31:0] s_apb_prdata,
    output logic [NT-1:0] s_apb_pready,
    output logic [NT-1:0] s_apb_pslverr,

    output logic [NT-1:0] irq,

    // Fuses
    input logic [     NT-1:0] fuse_tile_dead,
    input logic [H_LINKS-1:0] fuse_link_dead_h,
    input logic [V_LINKS-1:0] fuse_link_dead_v
);

  import lnc_pkg::*;

  localparam int LINK_W = link_word_w(FLIT_W);

  logic [NT-1:0][3:0] link_rx_valid;
  logic [NT-1:0][3:0][LINK_W-1:0] link_rx_word;
  logic [NT-1:0][3:0] link_tx_valid;
  logic [NT-1:0][3:0][LINK_W-1:0] link_tx_word;
  logic [NT-1:0][3:0] fuse_link_dead;
  logic [NT-1:0][3:0] fuse_neighbor_dead;
  logic [NT-1:0][3:0][3:0] fuse_neighbor_link_dead;

  for (genvar y = 0; y < MESH_Y; y++) begin : g_row
    for (genvar x = 0; x < MESH_X; x++) begin : g_column
      localparam int T = y * MESH_X + x;

      // Join links to the neighbors, north 0, east 1, south 2, west 3
      // An edge port sees no neighbor, so its receiver stays idle.
      if (y > 0) begin : g_north
        assign link_rx_valid[T][0] = link_tx_valid[T-MESH_X][2];
        assign link_rx_word[T][0] = link_tx_word[T-MESH_X][2];
        assign fuse_link_dead[T][0] = fuse_link_dead_v[(y-1)*MESH_X+x] || fuse_tile_dead[T-MESH_X];
        assign fuse_neighbor_dead[T][0] = fuse_tile_dead[T-MESH_X];
        assign fuse_neighbor_link_dead[T][0] = fuse_link_dead[T-MESH_X] | {4{fuse_tile_dead[T-MESH_X]}};
      end else begin : g_north_edge
        assign link_rx_valid[T][0] = 1'b0;
        assign link_rx_word[T][0] = '0;
        assign fuse_link_dead[T][0] = 1'b1;
        assign fuse_neighbor_dead[T][0] = 1'b1;
        assign fuse_neighbor_link_dead[T][0] = '1;
      end

      if (x < MESH_X - 1) begin : g_east
        assign link_rx_valid[T][1] = link_tx_valid[T+1][3];
        assign link_rx_word[T][1] = link_tx_word[T+1][3];
        assign fuse_link_dead[T][1] = fuse_link_dead_h[y*(MESH_X-1)+x] || fuse_tile_dead[T+1];
        assign fuse_neighbor_dead[T][1] = fuse_tile_dead[T+1];
        assign fuse_neighbor_link_dead[T][1] = fuse_link_dead[T+1] | {4{fuse_tile_dead[T+1]}};
      end else begin : g_east_edge
        assign link_rx_valid[T][1] = 1'b0;
        assign link_rx_word[T][1] = '0;
        assign fuse_link_dead[T][1] = 1'b1;
        assign fuse_neighbor_dead[T][1] = 1'b1;
        assign fuse_neighbor_link_dead[T][1] = '1;
      end

      if (y < MESH_Y - 1) begin : g_south
        assign link_rx_valid[T][2] = link_tx_valid[T+MESH_X][0];
        assign link_rx_word[T][2] = link_tx_word[T+MESH_X][0];
        assign fuse_link_dead[T][2] = fuse_link_dead_v[y*MESH_X+x] || fuse_tile_dead[T+MESH_X];
        assign fuse_neighbor_dead[T][2] = fuse_tile_dead[T+MESH_X];
        assign fuse_neighbor_link_dead[T][2] = fuse_link_dead[T+MESH_X] | {4{fuse_tile_dead[T+MESH_X]}};
      end else begin : g_south_edge
        assign link_rx_valid[T][2] = 1'b0;
        assign link_rx_word[T][2] = '0;
        assign fuse_link_dead[T][2] = 1'b1;
        assign fuse_neighbor_dead[T][2] = 1'b1;
        assign fuse_neighbor_link_dead[T][2] = '1;
      end

      if (x > 0) begin : g_west
        assign link_rx_valid[T][3] = link_tx_valid[T-1][1];
        assign link_rx_word[T][3] = link_tx_word[T-1][1];
        assign fuse_link_dead[T][3] = fuse_link_dead_h[y*(MESH_X-1)+x-1] || fuse_tile_dead[T-1];
        assign fuse_neighbor_dead[T][3] = fuse_tile_dead[T-1];
        assign fuse_neighbor_link_dead[T][3] = fuse_link_dead[T-1] | {4{fuse_tile_dead[T-1]}};
      end else begin : g_west_edge
        assign link_rx_valid[T][3] = 1'b0;
        assign link_rx_word[T][3] = '0;
        assign fuse_link_dead[T][3] = 1'b1;
        assign fuse_neighbor_dead[T][3] = 1'b1;
        assign fuse_neighbor_link_dead[T][3] = '1;
      end

      // Bind the tile's AXI ports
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

      assign initiator_port.awid = s_axi_awid[T];
      assign initiator_port.awaddr = s_axi_awaddr[T];
      assign initiator_port.awlen = s_axi_awlen[T];
      assign initiator_port.awsize = s_axi_awsize[T];
      assign initiator_port.awburst = s_axi_awburst[T];
      assign initiator_port.awlock = s_axi_awlock[T];
      assign initiator_port.awcache = s_axi_awcache[T];
      assign initiator_port.awprot = s_axi_awprot[T];
      assign initiator_port.awqos = s_axi_awqos[T];
      assign initiator_port.awvalid = s_axi_awvalid[T];
      assign initiator_port.wdata = s_axi_wdata[T];
      assign initiator_port.wstrb = s_axi_wstrb[T];
      assign initiator_port.wlast = s_axi_wlast[T];
      assign initiator_port.wvalid = s_axi_wvalid[T];
      assign initiator_port.bready = s_axi_bready[T];
      assign initiator_port.arid = s_axi_arid[T];
      assign initiator_port.araddr = s_axi_araddr[T];
      assign initiator_port.arlen = s_axi_arlen[T];
      assign initiator_port.arsize = s_axi_arsize[T];
      assign initiator_port.arburst = s_axi_arburst[T];
      assign initiator_port.arlock = s_axi_arlock[T];
      assign initiator_port.arcache = s_axi_arcache[T];
      assign initiator_port.arprot = s_axi_arprot[T];
      assign initiator_port.arqos = s_axi_arqos[T];
      assign initiator_port.arvalid = s_axi_arvalid[T];
      assign initiator_port.rready = s_axi_rready[T];
      assign s_axi_awready[T] = initiator_port.awready;
      assign s_axi_wready[T] = initiator_port.wready;
      assign s_axi_bid[T] = initiator_port.bid;
      assign s_axi_bresp[T] = initiator_port.bresp;
      assign s_axi_bvalid[T] = initiator_port.bvalid;
      assign s_axi_arready[T] = initiator_port.arready;
      assign s_axi_rid[T] = initiator_port.rid;
      assign s_axi_rdata[T] = initiator_port.rdata;
      assign s_axi_rresp[T] = initiator_port.rresp;
      assign s_axi_rlast[T] = initiator_port.rlast;
      assign s_axi_rvalid[T] = initiator_port.rvalid;

      assign target_port.awready = m_axi_awready[T];
      assign target_port.wready = m_axi_wready[T];
      assign target_port.bid = m_axi_bid[T];
      assign target_port.bresp = m_axi_bresp[T];
      assign target_port.bvalid = m_axi_bvalid[T];
      assign target_port.arready = m_axi_arready[T];
      assign target_port.rid = m_axi_rid[T];
      assign target_port.rdata = m_axi_rdata[T];
      assign target_port.rresp = m_axi_rresp[T];
      assign target_port.rlast = m_axi_rlast[T];
      assign target_port.rvalid = m_axi_rvalid[T];
      assign m_axi_awid[T] = target_port.awid;
      assign m_axi_awaddr[T] = target_port.awaddr;
      assign m_axi_awlen[T] = target_port.awlen;
      assign m_axi_awsize[T] = target_port.awsize;
      assign m_axi_awburst[T] = target_port.awburst;
      assign m_axi_awlock[T] = target_port.awlock;
      assign m_axi_awcache[T] = target_port.awcache;
      assign m_axi_awprot[T] = target_port.awprot;
      assign m_axi_awqos[T] = target_port.awqos;
      assign m_axi_awvalid[T] = target_port.awvalid;
      assign m_axi_wdata[T] = target_port.wdata;
      assign m_axi_wstrb[T] = target_port.wstrb;
      assign m_axi_wlast[T] = target_port.wlast;
      assign m_axi_wvalid[T] = target_port.wvalid;
      assign m_axi_bready[T] = target_port.bready;
      assign m_axi_arid[T] = target_port.arid;
      assign m_axi_araddr[T] = target_port.araddr;
      assign m_axi_arlen[T] = target_port.arlen;
      assign m_axi_arsize[T] = target_port.arsize;
      assign m_axi_arburst[T] = target_port.arburst;
      assign m_axi_arlock[T] = target_port.arlock;
      assign m_axi_arcache[T] = target_port.arcache;
      assign m_axi_arprot[T] = target_port.arprot;
      assign m_axi_arqos[T] = target_port.arqos;
      assign m_axi_arvalid[T] = target_port.arvalid;
      assign m_axi_rready[T] = target_port.rready;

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
          .clk_tile(clk_tile[T]),
          .rst_tile_n(rst_tile_n[T]),
          .tile(coord_t'{y: COORD_W'(y), x: COORD_W'(x)}),
          .fuse_tile_dead(fuse_tile_dead[T]),
          .fuse_link_dead(fuse_link_dead[T]),
          .fuse_neighbor_dead(fuse_neighbor_dead[T]),
          .fuse_neighbor_link_dead(fuse_neighbor_link_dead[T]),
          .link_rx_valid(link_rx_valid[T]),
          .link_rx_word(link_rx_word[T]),
          .link_tx_valid(link_tx_valid[T]),
          .link_tx_word(link_tx_word[T]),
          .s_axi(initiator_port),
          .m_axi(target_port),
          .s_apb_psel(s_apb_psel[T]),
          .s_apb_penable(s_apb_penable[T]),
          .s_apb_pwrite(s_apb_pwrite[T]),
          .s_apb_paddr(s_apb_paddr[T]),
          .s_apb_pwdata(s_apb_pwdata[T]),
          .s_apb_prdata(s_apb_prdata[T]),
          .s_apb_pready(s_apb_pready[T]),
          .s_apb_pslverr(s_apb_pslverr[T]),
          .irq(irq[T])
      );
    end
  end

endmodule
