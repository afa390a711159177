// Stream build mesh

module lnc_mesh_axis #(
    parameter int MESH_X = lnc_pkg::MESH_X_DEFAULT,
    parameter int MESH_Y = lnc_pkg::MESH_Y_DEFAULT,
    parameter int FLIT_W = lnc_pkg::FLIT_W_DEFAULT,
    parameter int NUM_VC = lnc_pkg::NUM_VC_DEFAULT,
    parameter int NUM_RVC = lnc_pkg::NUM_RVC_DEFAULT,
    parameter int VC_DEPTH = lnc_pkg::VC_DEPTH_DEFAULT,
    parameter int RVC_DEPTH = lnc_pkg::RVC_DEPTH_DEFAULT,
    parameter int STREAM_CHANNELS = 4,
    parameter int SEGMENT_FLITS = 4,
    parameter int CHANNEL_SEGMENTS = 4,
    localparam int NT = MESH_X * MESH_Y,
    localparam int H_LINKS = (MESH_X - 1) * MESH_Y,
    localparam int V_LINKS = MESH_X * (MESH_Y - 1),
    localparam int DATA_W = 64,
    localparam int KEEP_W = DATA_W / 8,
    localparam int DEST_W = 8,
    localparam int TID_W = 4
) (
    input logic          clk_mesh,
    input logic          rst_mesh_n,
    input logic [NT-1:0] clk_tile,
    input logic [NT-1:0] rst_tile_n,

    // AXI4-Stream slaves, data the tiles send
    input  logic [NT-1:0][DATA_W-1:0] s_axis_tdata,
    input  logic [NT-1:0][KEEP_W-1:0] s_axis_tkeep,
    input  logic [NT-1:0]             s_axis_tlast,
    input  logic [NT-1:0][DEST_W-1:0] s_axis_tdest,
    input  logic [NT-1:0][ TID_W-1:0] s_axis_tid,
    input  logic [NT-1:0]             s_axis_tvalid,
    output logic [NT-1:0]             s_axis_tready,

    // AXI4-Stream masters, data the tiles receive
    output logic [NT-1:0][DATA_W-1:0] m_axis_tdata,
    output logic [NT-1:0][KEEP_W-1:0] m_axis_tkeep,
    output logic [NT-1:0]             m_axis_tlast,
    output logic [NT-1:0][DEST_W-1:0] m_axis_tdest,
    output logic [NT-1:0][ TID_W-1:0] m_axis_tid,
    output logic [NT-1:0]             m_axis_tuser,
    output logic [NT-1:0]             m_axis_tvalid,
    input  logic [NT-1:0]             m_axis_tready,

    // APB slaves for the tiles' registers
    input  logic [NT-1:0]       s_apb_psel,
    input  logic [NT-1:0]       s_apb_penable,
    input  logic [NT-1:0]       s_apb_pwrite,
    input  logic [NT-1:0][11:0] s_apb_paddr,
    input  logic [NT-1:0][31:0] s_apb_pwdata,
    output logic [NT-1:0][31:0] s_apb_prdata,
    output logic [NT-1:0]       s_apb_pready,
    output logic [NT-1:0]       s_apb_pslverr,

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

  // Join links and fuses to the neighbors
  lnc_mesh_wiring #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y),
      .FLIT_W(FLIT_W)
  ) u_wiring (
      .link_tx_valid          (link_tx_valid),
      .link_tx_word           (link_tx_word),
      .link_rx_valid          (link_rx_valid),
      .link_rx_word           (link_rx_word),
      .fuse_tile_dead         (fuse_tile_dead),
      .fuse_link_dead_h       (fuse_link_dead_h),
      .fuse_link_dead_v       (fuse_link_dead_v),
      .fuse_link_dead         (fuse_link_dead),
      .fuse_neighbor_dead     (fuse_neighbor_dead),
      .fuse_neighbor_link_dead(fuse_neighbor_link_dead)
  );

  for (genvar y = 0; y < MESH_Y; y++) begin : g_row
    for (genvar x = 0; x < MESH_X; x++) begin : g_column
      localparam int T = y * MESH_X + x;

      lnc_tile_axis #(
          .FLIT_W          (FLIT_W),
          .MESH_X          (MESH_X),
          .MESH_Y          (MESH_Y),
          .NUM_VC          (NUM_VC),
          .NUM_RVC         (NUM_RVC),
          .VC_DEPTH        (VC_DEPTH),
          .RVC_DEPTH       (RVC_DEPTH),
          .STREAM_CHANNELS (STREAM_CHANNELS),
          .SEGMENT_FLITS   (SEGMENT_FLITS),
          .CHANNEL_SEGMENTS(CHANNEL_SEGMENTS)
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
          .s_axis_tdata(s_axis_tdata[T]),
          .s_axis_tkeep(s_axis_tkeep[T]),
          .s_axis_tlast(s_axis_tlast[T]),
          .s_axis_tdest(s_axis_tdest[T]),
          .s_axis_tid(s_axis_tid[T]),
          .s_axis_tvalid(s_axis_tvalid[T]),
          .s_axis_tready(s_axis_tready[T]),
          .m_axis_tdata(m_axis_tdata[T]),
          .m_axis_tkeep(m_axis_tkeep[T]),
          .m_axis_tlast(m_axis_tlast[T]),
          .m_axis_tdest(m_axis_tdest[T]),
          .m_axis_tid(m_axis_tid[T]),
          .m_axis_tuser(m_axis_tuser[T]),
          .m_axis_tvalid(m_axis_tvalid[T]),
          .m_axis_tready(m_axis_tready[T]),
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
