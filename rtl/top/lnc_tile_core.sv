// Tile router, registers and resets

module lnc_tile_core #(
    parameter int FLIT_W = lnc_pkg::FLIT_W_DEFAULT,
    parameter int MESH_X = lnc_pkg::MESH_X_DEFAULT,
    parameter int MESH_Y = lnc_pkg::MESH_Y_DEFAULT,
    parameter int NUM_VC = lnc_pkg::NUM_VC_DEFAULT,
    parameter int NUM_RVC = lnc_pkg::NUM_RVC_DEFAULT,
    parameter int VC_DEPTH = lnc_pkg::VC_DEPTH_DEFAULT,
    parameter int RVC_DEPTH = lnc_pkg::RVC_DEPTH_DEFAULT,
    parameter bit STREAM = 1'b0,
    parameter int SEGMENT_FLITS = 4,
    parameter int CHANNEL_SEGMENTS = 4,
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

    // APB slave for the tile's registers
    input  logic        s_apb_psel,
    input  logic        s_apb_penable,
    input  logic        s_apb_pwrite,
    input  logic [11:0] s_apb_paddr,
    input  logic [31:0] s_apb_pwdata,
    output logic [31:0] s_apb_prdata,
    output logic        s_apb_pready,
    output logic        s_apb_pslverr,

    output logic irq,

    // Synchronized resets for the NI
    output logic mesh_rst_n,
    output logic tile_rst_n,

    // NI side of the router and registers
           lnc_flit_if.rx                    inject,
           lnc_credit_if.tx                  inject_credit,
           lnc_flit_if.tx                    eject,
           lnc_credit_if.rx                  eject_credit,
    output lnc_pkg::mesh_cfg_t               cfg,
    output logic                             router_dead,
    input  lnc_pkg::ni_events_t              ni_events,
    output logic                [ 4:0]       segment_len,
    output logic                [ 4:0]       stream_credits,
    output logic                [15:0]       stream_timeout,
    input  logic                [15:0][31:0] stream_status
);

  import lnc_pkg::*;

  localparam int SPARES_W = 3;
  localparam int RETIRED_W = 8;
  localparam int PORT_VCS = NUM_CLASSES * (NUM_VC + NUM_RVC);
  localparam int STREAM_REGS = 16;
  localparam int SENT_BIT = 2;
  localparam int NOTICE_BIT = 3;
  localparam int SKIPPED_BIT = 4;

  fault_map_t fault_map;
  router_events_t router_events;
  logic [NUM_MESH_PORTS-1:0] soft_link_dead;
  logic [NUM_PORTS-1:0] port_failed;
  logic [NUM_PORTS-1:0][SPARES_W-1:0] spares_free;
  logic [NUM_PORTS-1:0][RETIRED_W-1:0] retired;
  logic [NUM_PORTS-1:0][PORT_VCS-1:0][DEPTH_W-1:0] vc_depths;
  logic [STREAM_REGS-1:0][31:0] channel_status;
  logic [STREAM_REGS-1:0] channel_sent;
  logic [STREAM_REGS-1:0] channel_notice;
  logic [STREAM_REGS-1:0] channel_skipped;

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
      .MESH_X   (MESH_X),
      .MESH_Y   (MESH_Y),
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

  // Take the channel event pulses off the status
  // They share the status bus with the channel state in its reserved bits,
  // which read as zero.
  always_comb begin
    for (int c = 0; c < STREAM_REGS; c++) begin
      channel_status[c] = stream_status[c];
      channel_status[c][SKIPPED_BIT:SENT_BIT] = '0;
      channel_sent[c] = stream_status[c][SENT_BIT];
      channel_notice[c] = stream_status[c][NOTICE_BIT];
      channel_skipped[c] = stream_status[c][SKIPPED_BIT];
    end
  end

  // Registers
  lnc_regs #(
      .MESH_X   (MESH_X),
      .MESH_Y   (MESH_Y),
      .FLIT_W   (FLIT_W),
      .NUM_VC   (NUM_VC),
      .NUM_RVC  (NUM_RVC),
      .VC_DEPTH (VC_DEPTH),
      .RVC_DEPTH(RVC_DEPTH),
      .STREAM   (STREAM),
      .SEGMENT_FLITS(SEGMENT_FLITS),
      .CHANNEL_SEGMENTS(CHANNEL_SEGMENTS),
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
      .vc_depths       (vc_depths),
      .segment_len     (segment_len),
      .stream_credits  (stream_credits),
      .stream_timeout  (stream_timeout),
      .stream_status   (channel_status),
      .stream_sent     (channel_sent),
      .stream_notice   (channel_notice),
      .stream_skipped  (channel_skipped)
  );

  assign cfg = cfg_bus.cfg;

endmodule
