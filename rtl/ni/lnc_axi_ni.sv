// AXI4 network interface

module lnc_axi_ni #(
    parameter int FLIT_W = lnc_pkg::FLIT_W_DEFAULT,
    parameter int MESH_X = lnc_pkg::MESH_X_DEFAULT,
    parameter int MESH_Y = lnc_pkg::MESH_Y_DEFAULT,
    parameter int NUM_VC = lnc_pkg::NUM_VC_DEFAULT,
    parameter int NUM_RVC = lnc_pkg::NUM_RVC_DEFAULT,
    parameter int VC_DEPTH = lnc_pkg::VC_DEPTH_DEFAULT,
    parameter int RVC_DEPTH = lnc_pkg::RVC_DEPTH_DEFAULT,
    parameter int ADDR_W = 40,
    parameter int TILE_LSB = 32,
    parameter int ROB_BEATS = 512,
    parameter int WBUF_BEATS = 512,
    parameter int RBUF_BEATS = 512,
    parameter int CDC_DEPTH = 8,
    localparam int ID_W = lnc_ni_pkg::ID_W,
    localparam int TARGET_ID_W = lnc_ni_pkg::TARGET_ID_W,
    localparam int DATA_W = lnc_ni_pkg::DATA_W,
    localparam int NUM_TAGS = lnc_ni_pkg::NUM_TAGS
) (
    input  logic                clk_mesh,
    input  logic                rst_mesh_n,
    input  logic                clk_tile,
    input  logic                rst_tile_n,
    input  lnc_pkg::coord_t     tile,
    input  logic                tile_dead,
    input  lnc_pkg::mesh_cfg_t  cfg,
    output lnc_pkg::ni_events_t events,

    // AXI4 slave, the tile's initiator, and master, the tile's target
    lnc_axi_if.slave  s_axi,
    lnc_axi_if.master m_axi,

    // Router local port
    lnc_flit_if.tx   inject,
    lnc_credit_if.rx inject_credit,
    lnc_flit_if.rx   eject,
    lnc_credit_if.tx eject_credit
);

  import lnc_pkg::*;
  import lnc_ni_pkg::*;

  localparam int UP_W = FLIT_W + 2;
  localparam int DOWN_W = FLIT_W + 3;
  localparam int CROSSINGS = 5;

  // Tile to mesh crossings: read requests, write requests, target responses
  logic tile_rdq_valid;
  logic tile_rdq_ready;
  flit_kind_e tile_rdq_kind;
  logic [FLIT_W-1:0] tile_rdq_data;
  logic tile_wrq_valid;
  logic tile_wrq_ready;
  flit_kind_e tile_wrq_kind;
  logic [FLIT_W-1:0] tile_wrq_data;
  logic tile_rsp_valid;
  logic tile_rsp_ready;
  flit_kind_e tile_rsp_kind;
  logic [FLIT_W-1:0] tile_rsp_data;
  logic [2:0] cross_valid;
  logic [2:0] cross_ready;
  logic [2:0][UP_W-1:0] cross_data;
  logic mesh_rdq_valid;
  logic mesh_rdq_ready;
  logic [UP_W-1:0] mesh_rdq;
  logic mesh_wrq_valid;
  logic mesh_wrq_ready;
  logic [UP_W-1:0] mesh_wrq;
  logic mesh_rsp_valid;
  logic mesh_rsp_ready;
  logic [UP_W-1:0] mesh_rsp;

  // Mesh to tile crossings: requests to the target, responses to the initiator
  logic mesh_tgt_valid;
  logic mesh_tgt_ready;
  flit_kind_e mesh_tgt_kind;
  logic mesh_tgt_poison;
  logic [FLIT_W-1:0] mesh_tgt_data;
  logic mesh_ini_valid;
  logic mesh_ini_ready;
  flit_kind_e mesh_ini_kind;
  logic mesh_ini_poison;
  logic [FLIT_W-1:0] mesh_ini_data;
  logic tile_tgt_valid;
  logic tile_tgt_ready;
  logic [DOWN_W-1:0] tile_tgt;
  logic tile_ini_valid;
  logic tile_ini_ready;
  logic [DOWN_W-1:0] tile_ini;

  logic [CROSSINGS-1:0] tile_side_up;
  logic [CROSSINGS-1:0] mesh_side_up;
  logic mesh_up;
  logic tile_up;
  logic tile_dead_sync;
  logic [NUM_SLOTS-1:0] tile_busy;
  logic [NUM_SLOTS-1:0] tile_busy_sync;
  logic [NUM_TAGS-1:0] tag_unusable;
  logic [NUM_TAGS-1:0] tag_unusable_q;
  logic [NUM_TAGS-1:0] tag_unusable_sync;
  logic [1:0] decerr_events;
  logic [1:0] slverr_events;
  logic timeout_event;
  logic late_event;

  // Check the widths of the AXI ports
  if (s_axi.ID_W != ID_W || s_axi.ADDR_W != ADDR_W || s_axi.DATA_W != DATA_W ||
      m_axi.ID_W != TARGET_ID_W || m_axi.ADDR_W != ADDR_W || m_axi.DATA_W != DATA_W)
  begin : g_port_width_error
    $error("AXI port widths differ from the NI's");
  end

  // Treat the other domain as down only once every crossing is down, so no
  // producer drops a valid that a crossing still takes
  assign mesh_up = |tile_side_up;
  assign tile_up = |mesh_side_up;

  // Bring slow signals across
  lnc_sync #(
      .WIDTH(1)
  ) u_sync_tile_dead (
      .clk  (clk_tile),
      .rst_n(rst_tile_n),
      .d    (tile_dead),
      .q    (tile_dead_sync)
  );

  // Each busy bit is a level from a tile-side flop
  lnc_sync #(
      .WIDTH(NUM_SLOTS)
  ) u_sync_busy (
      .clk  (clk_mesh),
      .rst_n(rst_mesh_n),
      .d    (tile_busy),
      .q    (tile_busy_sync)
  );

  // Register the unusable tags before their synchronizer
  // Each bit is decoded from the tracker's epoch window, so a flop keeps its
  // glitches out of the crossing.
  always_ff @(posedge clk_mesh) begin
    if (!rst_mesh_n) begin
      tag_unusable_q <= '0;
    end else begin
      tag_unusable_q <= tag_unusable;
    end
  end

  // Each unusable bit is a level from a mesh-side flop
  // A tag can still be taken in the cycles before its bit arrives, and the
  // mesh side then holds its request until the tag is usable.
  lnc_sync #(
      .WIDTH(NUM_TAGS)
  ) u_sync_unusable (
      .clk  (clk_tile),
      .rst_n(rst_tile_n),
      .d    (tag_unusable_q),
      .q    (tag_unusable_sync)
  );

  // Initiator
  lnc_axi_ni_initiator #(
      .FLIT_W   (FLIT_W),
      .MESH_X   (MESH_X),
      .MESH_Y   (MESH_Y),
      .ADDR_W   (ADDR_W),
      .TILE_LSB (TILE_LSB),
      .ROB_BEATS(ROB_BEATS)
  ) u_initiator (
      .clk             (clk_tile),
      .rst_n           (rst_tile_n),
      .tile            (tile),
      .tile_dead       (tile_dead_sync),
      .mesh_up         (mesh_up),
      .tag_unusable    (tag_unusable_sync),
      .s_axi           (s_axi),
      .rd_flit_valid   (tile_rdq_valid),
      .rd_flit_ready   (tile_rdq_ready),
      .rd_flit_kind    (tile_rdq_kind),
      .rd_flit_data    (tile_rdq_data),
      .wr_flit_valid   (tile_wrq_valid),
      .wr_flit_ready   (tile_wrq_ready),
      .wr_flit_kind    (tile_wrq_kind),
      .wr_flit_data    (tile_wrq_data),
      .resp_flit_valid (tile_ini_valid),
      .resp_flit_ready (tile_ini_ready),
      .resp_flit_kind  (flit_kind_e'(tile_ini[FLIT_W+:2])),
      .resp_flit_poison(tile_ini[FLIT_W+2]),
      .resp_flit_data  (tile_ini[FLIT_W-1:0]),
      .decerr_events   (decerr_events),
      .slverr_events   (slverr_events)
  );

  // Target
  lnc_axi_ni_target #(
      .FLIT_W    (FLIT_W),
      .ADDR_W    (ADDR_W),
      .WBUF_BEATS(WBUF_BEATS),
      .RBUF_BEATS(RBUF_BEATS)
  ) u_target (
      .clk            (clk_tile),
      .rst_n          (rst_tile_n),
      .mesh_up        (mesh_up),
      .m_axi          (m_axi),
      .req_flit_valid (tile_tgt_valid),
      .req_flit_ready (tile_tgt_ready),
      .req_flit_kind  (flit_kind_e'(tile_tgt[FLIT_W+:2])),
      .req_flit_poison(tile_tgt[FLIT_W+2]),
      .req_flit_data  (tile_tgt[FLIT_W-1:0]),
      .resp_flit_valid(tile_rsp_valid),
      .resp_flit_ready(tile_rsp_ready),
      .resp_flit_kind (tile_rsp_kind),
      .resp_flit_data (tile_rsp_data),
      .busy           (tile_busy)
  );

  // Cross between the domains
  lnc_cdc_fifo #(
      .WIDTH(UP_W),
      .DEPTH(CDC_DEPTH)
  ) u_cdc_rdq (
      .wr_clk    (clk_tile),
      .wr_rst_n  (rst_tile_n),
      .wr_valid  (tile_rdq_valid),
      .wr_ready  (tile_rdq_ready),
      .wr_data   ({tile_rdq_kind, tile_rdq_data}),
      .wr_side_up(tile_side_up[0]),
      .rd_clk    (clk_mesh),
      .rd_rst_n  (rst_mesh_n),
      .rd_valid  (cross_valid[0]),
      .rd_ready  (cross_ready[0]),
      .rd_data   (cross_data[0]),
      .rd_side_up(mesh_side_up[0])
  );

  lnc_cdc_fifo #(
      .WIDTH(UP_W),
      .DEPTH(CDC_DEPTH)
  ) u_cdc_wrq (
      .wr_clk    (clk_tile),
      .wr_rst_n  (rst_tile_n),
      .wr_valid  (tile_wrq_valid),
      .wr_ready  (tile_wrq_ready),
      .wr_data   ({tile_wrq_kind, tile_wrq_data}),
      .wr_side_up(tile_side_up[1]),
      .rd_clk    (clk_mesh),
      .rd_rst_n  (rst_mesh_n),
      .rd_valid  (cross_valid[1]),
      .rd_ready  (cross_ready[1]),
      .rd_data   (cross_data[1]),
      .rd_side_up(mesh_side_up[1])
  );

  lnc_cdc_fifo #(
      .WIDTH(UP_W),
      .DEPTH(CDC_DEPTH)
  ) u_cdc_rsp (
      .wr_clk    (clk_tile),
      .wr_rst_n  (rst_tile_n),
      .wr_valid  (tile_rsp_valid),
      .wr_ready  (tile_rsp_ready),
      .wr_data   ({tile_rsp_kind, tile_rsp_data}),
      .wr_side_up(tile_side_up[2]),
      .rd_clk    (clk_mesh),
      .rd_rst_n  (rst_mesh_n),
      .rd_valid  (cross_valid[2]),
      .rd_ready  (cross_ready[2]),
      .rd_data   (cross_data[2]),
      .rd_side_up(mesh_side_up[2])
  );

  lnc_cdc_fifo #(
      .WIDTH(DOWN_W),
      .DEPTH(CDC_DEPTH)
  ) u_cdc_tgt (
      .wr_clk    (clk_mesh),
      .wr_rst_n  (rst_mesh_n),
      .wr_valid  (mesh_tgt_valid),
      .wr_ready  (mesh_tgt_ready),
      .wr_data   ({mesh_tgt_poison, mesh_tgt_kind, mesh_tgt_data}),
      .wr_side_up(mesh_side_up[3]),
      .rd_clk    (clk_tile),
      .rd_rst_n  (rst_tile_n),
      .rd_valid  (tile_tgt_valid),
      .rd_ready  (tile_tgt_ready),
      .rd_data   (tile_tgt),
      .rd_side_up(tile_side_up[3])
  );

  lnc_cdc_fifo #(
      .WIDTH(DOWN_W),
      .DEPTH(CDC_DEPTH)
  ) u_cdc_ini (
      .wr_clk    (clk_mesh),
      .wr_rst_n  (rst_mesh_n),
      .wr_valid  (mesh_ini_valid),
      .wr_ready  (mesh_ini_ready),
      .wr_data   ({mesh_ini_poison, mesh_ini_kind, mesh_ini_data}),
      .wr_side_up(mesh_side_up[4]),
      .rd_clk    (clk_tile),
      .rd_rst_n  (rst_tile_n),
      .rd_valid  (tile_ini_valid),
      .rd_ready  (tile_ini_ready),
      .rd_data   (tile_ini),
      .rd_side_up(tile_side_up[4])
  );

  // Register the crossing outputs toward injection
  // The injection arbiter decodes the heads of all three streams, so it reads
  // registers instead of the crossing RAMs and their Gray-decoded pointers. A
  // buffer is emptied while its crossing is down, so it delivers no word after
  // the reset has reached this side.
  lnc_axi_ni_skid #(
      .WIDTH(UP_W)
  ) u_stage_rdq (
      .clk      (clk_mesh),
      .rst_n    (rst_mesh_n),
      .flush    (!mesh_side_up[0]),
      .in_valid (cross_valid[0]),
      .in_ready (cross_ready[0]),
      .in_data  (cross_data[0]),
      .out_valid(mesh_rdq_valid),
      .out_ready(mesh_rdq_ready),
      .out_data (mesh_rdq)
  );

  lnc_axi_ni_skid #(
      .WIDTH(UP_W)
  ) u_stage_wrq (
      .clk      (clk_mesh),
      .rst_n    (rst_mesh_n),
      .flush    (!mesh_side_up[1]),
      .in_valid (cross_valid[1]),
      .in_ready (cross_ready[1]),
      .in_data  (cross_data[1]),
      .out_valid(mesh_wrq_valid),
      .out_ready(mesh_wrq_ready),
      .out_data (mesh_wrq)
  );

  lnc_axi_ni_skid #(
      .WIDTH(UP_W)
  ) u_stage_rsp (
      .clk      (clk_mesh),
      .rst_n    (rst_mesh_n),
      .flush    (!mesh_side_up[2]),
      .in_valid (cross_valid[2]),
      .in_ready (cross_ready[2]),
      .in_data  (cross_data[2]),
      .out_valid(mesh_rsp_valid),
      .out_ready(mesh_rsp_ready),
      .out_data (mesh_rsp)
  );

  // Mesh side
  lnc_axi_ni_mesh #(
      .FLIT_W   (FLIT_W),
      .MESH_X   (MESH_X),
      .MESH_Y   (MESH_Y),
      .NUM_VC   (NUM_VC),
      .NUM_RVC  (NUM_RVC),
      .VC_DEPTH (VC_DEPTH),
      .RVC_DEPTH(RVC_DEPTH)
  ) u_mesh (
      .clk          (clk_mesh),
      .rst_n        (rst_mesh_n),
      .tile         (tile),
      .cfg          (cfg),
      .tile_up      (tile_up),
      .tile_busy    (tile_busy_sync),
      .rdq_valid    (mesh_rdq_valid),
      .rdq_ready    (mesh_rdq_ready),
      .rdq_kind     (flit_kind_e'(mesh_rdq[FLIT_W+:2])),
      .rdq_data     (mesh_rdq[FLIT_W-1:0]),
      .wrq_valid    (mesh_wrq_valid),
      .wrq_ready    (mesh_wrq_ready),
      .wrq_kind     (flit_kind_e'(mesh_wrq[FLIT_W+:2])),
      .wrq_data     (mesh_wrq[FLIT_W-1:0]),
      .rsp_valid    (mesh_rsp_valid),
      .rsp_ready    (mesh_rsp_ready),
      .rsp_kind     (flit_kind_e'(mesh_rsp[FLIT_W+:2])),
      .rsp_data     (mesh_rsp[FLIT_W-1:0]),
      .tgt_valid    (mesh_tgt_valid),
      .tgt_ready    (mesh_tgt_ready),
      .tgt_kind     (mesh_tgt_kind),
      .tgt_poison   (mesh_tgt_poison),
      .tgt_data     (mesh_tgt_data),
      .ini_valid    (mesh_ini_valid),
      .ini_ready    (mesh_ini_ready),
      .ini_kind     (mesh_ini_kind),
      .ini_poison   (mesh_ini_poison),
      .ini_data     (mesh_ini_data),
      .inject       (inject),
      .inject_credit(inject_credit),
      .eject        (eject),
      .eject_credit (eject_credit),
      .tag_unusable (tag_unusable),
      .timeout_event(timeout_event),
      .late_event   (late_event)
  );

  // Count error completions in the mesh domain
  for (genvar i = 0; i < 2; i++) begin : g_events
    logic [1:0] decerr_count;
    logic [1:0] slverr_count;

    lnc_axi_ni_count_cdc u_decerr (
        .src_clk  (clk_tile),
        .src_rst_n(rst_tile_n),
        .src_event(decerr_events > 2'(i)),
        .dst_clk  (clk_mesh),
        .dst_rst_n(rst_mesh_n),
        .dst_count(decerr_count)
    );

    lnc_axi_ni_count_cdc u_slverr (
        .src_clk  (clk_tile),
        .src_rst_n(rst_tile_n),
        .src_event(slverr_events > 2'(i)),
        .dst_clk  (clk_mesh),
        .dst_rst_n(rst_mesh_n),
        .dst_count(slverr_count)
    );
  end

  // Register the events
  // The counters take the error counts of both crossings in the mesh cycle
  // after they arrive, up to four a cycle, so no count waits. The timeout and
  // late-response events are decided late in the mesh cycle, so they reach
  // the counters one cycle after the event.
  always_ff @(posedge clk_mesh) begin
    if (!rst_mesh_n) begin
      events <= '0;
    end else begin
      events.decerr <= NI_EVENT_W'(g_events[0].decerr_count) +
          NI_EVENT_W'(g_events[1].decerr_count);
      events.slverr <= NI_EVENT_W'(g_events[0].slverr_count) +
          NI_EVENT_W'(g_events[1].slverr_count);
      events.timeout <= NI_EVENT_W'(timeout_event);
      events.late_response <= late_event;
    end
  end

endmodule
