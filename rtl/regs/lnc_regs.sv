// Tile register block

module lnc_regs
  import lnc_pkg::*;
#(
    parameter int unsigned MESH_X = MESH_X_DEFAULT,
    parameter int unsigned MESH_Y = MESH_Y_DEFAULT,
    parameter int unsigned FLIT_W = FLIT_W_DEFAULT,
    parameter int unsigned NUM_VC = NUM_VC_DEFAULT,
    parameter int unsigned NUM_RVC = NUM_RVC_DEFAULT,
    parameter int unsigned VC_DEPTH = VC_DEPTH_DEFAULT,
    parameter int unsigned RVC_DEPTH = RVC_DEPTH_DEFAULT,
    parameter bit STREAM = 1'b0,
    parameter int unsigned SEGMENT_FLITS = 4,
    parameter int unsigned CHANNEL_SEGMENTS = 4,
    parameter int unsigned SPARES_W = 3,
    parameter int unsigned RETIRED_W = 8,
    parameter int unsigned PORT_VCS = NUM_CLASSES * (NUM_VC + NUM_RVC)
) (
    input  logic                                                            clk_tile,
    input  logic                                                            rst_tile_n,
    input  logic                                                            s_apb_psel,
    input  logic                                                            s_apb_penable,
    input  logic                                                            s_apb_pwrite,
    input  logic           [              11:0]                             s_apb_paddr,
    input  logic           [              31:0]                             s_apb_pwdata,
    output logic           [              31:0]                             s_apb_prdata,
    output logic                                                            s_apb_pready,
    output logic                                                            s_apb_pslverr,
    output logic                                                            irq,
    input  logic                                                            clk_mesh,
    input  logic                                                            rst_mesh_n,
    input  coord_t                                                          tile,
           lnc_cfg_if.regs                                                  cfg_bus,
    input  ni_events_t                                                      ni_events,
    input  fault_map_t                                                      fault_map,
    input  logic                                                            router_dead,
    output logic           [NUM_MESH_PORTS-1:0]                             soft_link_dead,
    input  logic           [     NUM_PORTS-1:0][ SPARES_W-1:0]              slot_spares_free,
    input  logic           [     NUM_PORTS-1:0][RETIRED_W-1:0]              slot_retired,
    input  logic           [     NUM_PORTS-1:0]                             slot_port_failed,
    input  logic           [     NUM_PORTS-1:0][ PORT_VCS-1:0][DEPTH_W-1:0] vc_depths,
    output logic           [               4:0]                             segment_len,
    output logic           [               4:0]                             stream_credits,
    output logic           [              15:0]                             stream_timeout,
    input  logic           [              15:0][         31:0]              stream_status = '0,
    input  logic           [              15:0]                             stream_sent = '0,
    input  logic           [              15:0]                             stream_notice = '0,
    input  logic           [              15:0]                             stream_skipped = '0
);

  localparam int unsigned ADDR_W = 12;
  localparam int unsigned DATA_W = 32;
  localparam int unsigned DROPPED_BIT = 5;

  logic xfer_req;
  logic xfer_write;
  logic [ADDR_W-1:0] xfer_addr;
  logic [DATA_W-1:0] xfer_wdata;
  logic xfer_ack;
  logic [DATA_W-1:0] xfer_rdata;
  logic xfer_error;
  logic mesh_irq;
  logic tile_reset_req;
  logic tile_reset_ack;
  logic tile_reset_hold;
  logic mesh_reset_req;
  logic mesh_reset_ack;
  logic mesh_reset_hold;
  logic [15:0][DATA_W-1:0] channel_status;
  logic [15:0] channel_dropped;

  lnc_reg_if #(
      .ADDR_W(ADDR_W),
      .DATA_W(DATA_W)
  ) reg_bus ();

  // Tile side
  lnc_regs_apb #(
      .ADDR_W(ADDR_W),
      .DATA_W(DATA_W)
  ) u_apb (
      .clk            (clk_tile),
      .rst_n          (rst_tile_n),
      .psel           (s_apb_psel),
      .penable        (s_apb_penable),
      .pwrite         (s_apb_pwrite),
      .paddr          (s_apb_paddr),
      .pwdata         (s_apb_pwdata),
      .prdata         (s_apb_prdata),
      .pready         (s_apb_pready),
      .pslverr        (s_apb_pslverr),
      .irq            (irq),
      .xfer_req       (xfer_req),
      .xfer_write     (xfer_write),
      .xfer_addr      (xfer_addr),
      .xfer_wdata     (xfer_wdata),
      .xfer_ack       (xfer_ack),
      .xfer_rdata     (xfer_rdata),
      .xfer_error     (xfer_error),
      .mesh_irq       (mesh_irq),
      .mesh_reset_req (mesh_reset_req),
      .mesh_reset_ack (mesh_reset_ack),
      .mesh_reset_hold(mesh_reset_hold),
      .tile_reset_req (tile_reset_req),
      .tile_reset_ack (tile_reset_ack),
      .tile_reset_hold(tile_reset_hold)
  );

  // Mesh side
  lnc_regs_mesh #(
      .ADDR_W(ADDR_W),
      .DATA_W(DATA_W)
  ) u_mesh (
      .clk            (clk_mesh),
      .rst_n          (rst_mesh_n),
      .xfer_req       (xfer_req),
      .xfer_write     (xfer_write),
      .xfer_addr      (xfer_addr),
      .xfer_wdata     (xfer_wdata),
      .xfer_ack       (xfer_ack),
      .xfer_rdata     (xfer_rdata),
      .xfer_error     (xfer_error),
      .tile_reset_req (tile_reset_req),
      .tile_reset_ack (tile_reset_ack),
      .tile_reset_hold(tile_reset_hold),
      .mesh_reset_req (mesh_reset_req),
      .mesh_reset_ack (mesh_reset_ack),
      .mesh_reset_hold(mesh_reset_hold),
      .bus            (reg_bus.master)
  );

  // Take the drop pulses off the channel status
  // The stream tile passes them in reserved status bit 5, which reads as zero.
  always_comb begin
    for (int c = 0; c < 16; c++) begin
      channel_status[c] = stream_status[c];
      channel_status[c][DROPPED_BIT] = 1'b0;
      channel_dropped[c] = stream_status[c][DROPPED_BIT];
    end
  end

  lnc_regs_file #(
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
      .RETIRED_W(RETIRED_W),
      .PORT_VCS (PORT_VCS)
  ) u_file (
      .clk             (clk_mesh),
      .rst_n           (rst_mesh_n),
      .bus             (reg_bus.slave),
      .cfg_bus         (cfg_bus),
      .tile            (tile),
      .ni_events       (ni_events),
      .fault_map       (fault_map),
      .router_dead     (router_dead),
      .soft_link_dead  (soft_link_dead),
      .slot_spares_free(slot_spares_free),
      .slot_retired    (slot_retired),
      .slot_port_failed(slot_port_failed),
      .vc_depths       (vc_depths),
      .irq             (mesh_irq),
      .segment_len     (segment_len),
      .stream_credits  (stream_credits),
      .stream_timeout  (stream_timeout),
      .stream_status   (channel_status),
      .stream_sent     (stream_sent),
      .stream_notice   (stream_notice),
      .stream_skipped  (stream_skipped),
      .stream_dropped  (channel_dropped)
  );

endmodule
