// AXI4-Stream network interface

module lnc_axis_ni #(
    parameter int FLIT_W = 256,
    parameter int MESH_X = 4,
    parameter int MESH_Y = 4,
    parameter int NUM_VC = 2,
    parameter int NUM_RVC = 3,
    parameter int VC_DEPTH = 8,
    parameter int RVC_DEPTH = 4,
    parameter int STREAM_CHANNELS = 4,
    parameter int SEGMENT_FLITS = 4,
    parameter int CHANNEL_SEGMENTS = 4,
    localparam int DATA_W = lnc_axis_ni_pkg::DATA_W,
    localparam int KEEP_W = lnc_axis_ni_pkg::KEEP_W,
    localparam int TID_W = lnc_axis_ni_pkg::TID_W,
    localparam int LEN_W = lnc_axis_ni_pkg::LEN_W,
    localparam int SEQ_W = lnc_axis_ni_pkg::SEQUENCE_W
) (
    input logic                           clk_mesh,
    input logic                           rst_mesh_n,
    input logic                           clk_tile,
    input logic                           rst_tile_n,
    input lnc_pkg::coord_t                tile,
    input logic                           tile_dead,
    input lnc_pkg::mesh_cfg_t             cfg,
    input logic               [LEN_W-1:0] segment_len,
    input logic               [LEN_W-1:0] credit_limit,
    input logic               [     15:0] recv_timeout,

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

    // Router local port
    lnc_flit_if.tx   inject,
    lnc_credit_if.rx inject_credit,
    lnc_flit_if.rx   eject,
    lnc_credit_if.tx eject_credit,

    // Events and status
    output lnc_pkg::ni_events_t                                  events,
    output logic                [STREAM_CHANNELS-1:0][LEN_W-1:0] status_credits,
    output logic                [STREAM_CHANNELS-1:0][SEQ_W-1:0] status_send_seq,
    output logic                [STREAM_CHANNELS-1:0][SEQ_W-1:0] status_recv_seq,
    output logic                [STREAM_CHANNELS-1:0]            status_unreachable,
    output logic                [STREAM_CHANNELS-1:0]            status_gap,
    output logic                [STREAM_CHANNELS-1:0]            status_sent,
    output logic                [STREAM_CHANNELS-1:0]            status_notice,
    output logic                [STREAM_CHANNELS-1:0]            status_skipped,
    output logic                [STREAM_CHANNELS-1:0]            status_dropped
);

  import lnc_pkg::*;
  import lnc_axis_ni_pkg::*;

  localparam int CROSSING_DEPTH = 8;

  in_beat_t tile_in_beat;
  in_beat_t mesh_in_beat;
  out_beat_t mesh_out_beat;
  out_beat_t tile_out_beat;
  out_beat_t tile_recv_beat;
  logic tile_send_valid;
  logic tile_send_ready;
  logic tile_recv_valid;
  logic tile_recv_ready;
  logic mesh_in_valid;
  logic mesh_in_ready;
  logic mesh_out_valid;
  logic mesh_out_ready;
  logic [1:0] tile_side_up;
  logic [1:0] mesh_side_up;
  logic tile_up;

  // Beats toward the mesh
  assign tile_in_beat = '{
          data: s_axis_tdata,
          keep: s_axis_tkeep,
          last: s_axis_tlast,
          dest: coord_t'(s_axis_tdest),
          id: s_axis_tid
      };

  lnc_cdc_fifo #(
      .WIDTH($bits(in_beat_t)),
      .DEPTH(CROSSING_DEPTH)
  ) u_send_crossing (
      .wr_clk    (clk_tile),
      .wr_rst_n  (rst_tile_n),
      .wr_valid  (tile_send_valid),
      .wr_ready  (tile_send_ready),
      .wr_data   (tile_in_beat),
      .wr_side_up(tile_side_up[0]),
      .rd_clk    (clk_mesh),
      .rd_rst_n  (rst_mesh_n),
      .rd_valid  (mesh_in_valid),
      .rd_ready  (mesh_in_ready),
      .rd_data   (mesh_in_beat),
      .rd_side_up(mesh_side_up[0])
  );

  // Beats toward the tile
  lnc_cdc_fifo #(
      .WIDTH($bits(out_beat_t)),
      .DEPTH(CROSSING_DEPTH)
  ) u_recv_crossing (
      .wr_clk    (clk_mesh),
      .wr_rst_n  (rst_mesh_n),
      .wr_valid  (mesh_out_valid),
      .wr_ready  (mesh_out_ready),
      .wr_data   (mesh_out_beat),
      .wr_side_up(mesh_side_up[1]),
      .rd_clk    (clk_tile),
      .rd_rst_n  (rst_tile_n),
      .rd_valid  (tile_recv_valid),
      .rd_ready  (tile_recv_ready),
      .rd_data   (tile_recv_beat),
      .rd_side_up(tile_side_up[1])
  );

  // Tile side of both crossings
  lnc_axis_ni_tile u_tile (
      .clk         (clk_tile),
      .rst_n       (rst_tile_n),
      .s_id        (s_axis_tid),
      .s_last      (s_axis_tlast),
      .s_valid     (s_axis_tvalid),
      .s_ready     (s_axis_tready),
      .send_valid  (tile_send_valid),
      .send_ready  (tile_send_ready),
      .send_side_up(tile_side_up[0]),
      .recv_beat   (tile_recv_beat),
      .recv_valid  (tile_recv_valid),
      .recv_ready  (tile_recv_ready),
      .recv_side_up(tile_side_up[1]),
      .m_beat      (tile_out_beat),
      .m_valid     (m_axis_tvalid),
      .m_ready     (m_axis_tready)
  );

  assign m_axis_tdata = tile_out_beat.data;
  assign m_axis_tkeep = tile_out_beat.keep;
  assign m_axis_tlast = tile_out_beat.last;
  assign m_axis_tuser = tile_out_beat.user;
  assign m_axis_tdest = tile_out_beat.dest;
  assign m_axis_tid = tile_out_beat.id;

  // Tile side seen from the mesh
  assign tile_up = |mesh_side_up;

  // Mesh side
  lnc_axis_ni_mesh #(
      .FLIT_W          (FLIT_W),
      .MESH_X          (MESH_X),
      .MESH_Y          (MESH_Y),
      .NUM_VC          (NUM_VC),
      .NUM_RVC         (NUM_RVC),
      .VC_DEPTH        (VC_DEPTH),
      .RVC_DEPTH       (RVC_DEPTH),
      .CHANNELS        (STREAM_CHANNELS),
      .SEGMENT_FLITS   (SEGMENT_FLITS),
      .CHANNEL_SEGMENTS(CHANNEL_SEGMENTS)
  ) u_mesh (
      .clk               (clk_mesh),
      .rst_n             (rst_mesh_n),
      .tile              (tile),
      .cfg               (cfg),
      .tile_dead         (tile_dead),
      .tile_up           (tile_up),
      .segment_len       (segment_len),
      .credit_limit      (credit_limit),
      .recv_timeout      (recv_timeout),
      .send_valid        (mesh_in_valid),
      .send_ready        (mesh_in_ready),
      .send_beat         (mesh_in_beat),
      .recv_valid        (mesh_out_valid),
      .recv_ready        (mesh_out_ready),
      .recv_beat         (mesh_out_beat),
      .inject            (inject),
      .inject_credit     (inject_credit),
      .eject             (eject),
      .eject_credit      (eject_credit),
      .events            (events),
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
