// Stream build tile

module lnc_tile_axis #(
    parameter int FLIT_W = lnc_pkg::FLIT_W_DEFAULT,
    parameter int MESH_X = lnc_pkg::MESH_X_DEFAULT,
    parameter int MESH_Y = lnc_pkg::MESH_Y_DEFAULT,
    parameter int NUM_VC = lnc_pkg::NUM_VC_DEFAULT,
    parameter int NUM_RVC = lnc_pkg::NUM_RVC_DEFAULT,
    parameter int VC_DEPTH = lnc_pkg::VC_DEPTH_DEFAULT,
    parameter int RVC_DEPTH = lnc_pkg::RVC_DEPTH_DEFAULT,
    parameter int STREAM_CHANNELS = 4,
    parameter int SEGMENT_FLITS = 4,
    parameter int CHANNEL_SEGMENTS = 4,
    localparam int LINK_W = lnc_pkg::link_word_w(FLIT_W),
    localparam int DATA_W = lnc_axis_ni_pkg::DATA_W,
    localparam int KEEP_W = lnc_axis_ni_pkg::KEEP_W,
    localparam int TID_W = lnc_axis_ni_pkg::TID_W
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

    // AXI4-Stream slave, data the tile sends
    input  logic [DATA_W-1:0] s_axis_tdata,
    input  logic [KEEP_W-1:0] s_axis_tkeep,
    input  logic              s_axis_tlast,
    input  logic [       7:0] s_axis_tdest,
    input  logic [ TID_W-1:0] s_axis_tid,
    input  logic              s_axis_tvalid,
    output logic              s_axis_tready,

    // AXI4-Stream master, data the tile receives
    output logic [DATA_W-1:0] m_axis_tdata,
    output logic [KEEP_W-1:0] m_axis_tkeep,
    output logic              m_axis_tlast,
    output logic [       7:0] m_axis_tdest,
    output logic [ TID_W-1:0] m_axis_tid,
    output logic              m_axis_tuser,
    output logic              m_axis_tvalid,
    input  logic              m_axis_tready,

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
  import lnc_axis_ni_pkg::LEN_W;
  import lnc_axis_ni_pkg::SEQUENCE_W;

  localparam int STATUS_REGS = 16;

  logic mesh_rst_n;
  logic tile_rst_n;
  mesh_cfg_t cfg;
  logic router_dead;
  ni_events_t ni_events;
  logic [4:0] segment_len;
  logic [4:0] stream_credits;
  logic [15:0] stream_timeout;
  logic [STATUS_REGS-1:0][31:0] stream_status;
  logic [STREAM_CHANNELS-1:0][LEN_W-1:0] status_credits;
  logic [STREAM_CHANNELS-1:0][SEQUENCE_W-1:0] status_send_seq;
  logic [STREAM_CHANNELS-1:0][SEQUENCE_W-1:0] status_recv_seq;
  logic [STREAM_CHANNELS-1:0] status_unreachable;
  logic [STREAM_CHANNELS-1:0] status_gap;
  logic [STREAM_CHANNELS-1:0] status_sent;
  logic [STREAM_CHANNELS-1:0] status_notice;
  logic [STREAM_CHANNELS-1:0] status_skipped;
  logic [STREAM_CHANNELS-1:0] status_dropped;

  lnc_flit_if #(.FLIT_W(FLIT_W)) inject ();
  lnc_flit_if #(.FLIT_W(FLIT_W)) eject ();
  lnc_credit_if inject_credit ();
  lnc_credit_if eject_credit ();

  // Router, registers and resets
  lnc_tile_core #(
      .FLIT_W       (FLIT_W),
      .MESH_X       (MESH_X),
      .MESH_Y       (MESH_Y),
      .NUM_VC       (NUM_VC),
      .NUM_RVC      (NUM_RVC),
      .VC_DEPTH     (VC_DEPTH),
      .RVC_DEPTH    (RVC_DEPTH),
      .STREAM       (1'b1),
      .SEGMENT_FLITS(SEGMENT_FLITS),
      .CHANNEL_SEGMENTS(CHANNEL_SEGMENTS)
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
      .segment_len            (segment_len),
      .stream_credits         (stream_credits),
      .stream_timeout         (stream_timeout),
      .stream_status          (stream_status)
  );

  // Gather channel status for the registers
  // The channel event pulses ride in reserved status bits 5:2, which the
  // core and the register block take off before the status is read.
  always_comb begin
    stream_status = '0;
    for (int c = 0; c < STREAM_CHANNELS; c++) begin
      stream_status[c][31:24] = status_recv_seq[c];
      stream_status[c][23:16] = status_send_seq[c];
      stream_status[c][12:8] = status_credits[c];
      stream_status[c][5] = status_dropped[c];
      stream_status[c][4] = status_skipped[c];
      stream_status[c][3] = status_notice[c];
      stream_status[c][2] = status_sent[c];
      stream_status[c][1] = status_gap[c];
      stream_status[c][0] = status_unreachable[c];
    end
  end

  // Network interface
  lnc_axis_ni #(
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
  ) u_ni (
      .clk_mesh          (clk_mesh),
      .rst_mesh_n        (mesh_rst_n),
      .clk_tile          (clk_tile),
      .rst_tile_n        (tile_rst_n),
      .tile              (tile),
      .tile_dead         (router_dead),
      .cfg               (cfg),
      .segment_len       (segment_len),
      .credit_limit      (stream_credits),
      .recv_timeout      (stream_timeout),
      .s_axis_tdata      (s_axis_tdata),
      .s_axis_tkeep      (s_axis_tkeep),
      .s_axis_tlast      (s_axis_tlast),
      .s_axis_tdest      (s_axis_tdest),
      .s_axis_tid        (s_axis_tid),
      .s_axis_tvalid     (s_axis_tvalid),
      .s_axis_tready     (s_axis_tready),
      .m_axis_tdata      (m_axis_tdata),
      .m_axis_tkeep      (m_axis_tkeep),
      .m_axis_tlast      (m_axis_tlast),
      .m_axis_tdest      (m_axis_tdest),
      .m_axis_tid        (m_axis_tid),
      .m_axis_tuser      (m_axis_tuser),
      .m_axis_tvalid     (m_axis_tvalid),
      .m_axis_tready     (m_axis_tready),
      .inject            (inject),
      .inject_credit     (inject_credit),
      .eject             (eject),
      .eject_credit      (eject_credit),
      .events            (ni_events),
      .status_credits    (status_credits),
      .status_send_seq   (status_send_seq),
      .status_recv_seq   (status_recv_seq),
      .status_unreachable(status_unreachable),
      .status_gap        (status_gap),
      .status_sent       (status_sent),
      .status_notice     (status_notice),
      .status_skipped    (status_skipped),
      .status_dropped    (status_dropped)
  );

endmodule
