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
  localparam int PENDING_W = 8;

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
  logic drain_toggle;
  logic drain_toggle_sync;
  logic drain_toggle_seen;
  logic drain_tick;
  logic [NUM_SLOTS-1:0] tile_busy;
  logic [NUM_SLOTS-1:0] tile_busy_sync;
  logic [1:0] decerr_events;
  logic [1:0] slverr_events;
  logic timeout_event;
  logic late_event;
  logic [PENDING_W-1:0] decerr_pending;
  logic [PENDING_W-1:0] slverr_pending;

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

  lnc_sync #(
      .WIDTH(1)
  ) u_sync_drain (
      .clk  (clk_tile),
      .rst_n(rst_tile_n),
      .d    (drain_toggle),
      .q    (drain_toggle_sync)
  );

  always_ff @(posedge clk_tile) begin
    if (!rst_tile_n) begin
      drain_toggle_seen <= 1'b0;
    end else begin
      drain_toggle_seen <= drain_toggle_sync;
    end
  end

  assign drain_tick = (drain_toggle_sync != drain_toggle_seen);

  // Each busy bit is a level that only the tile side changes
  lnc_sync #(
      .WIDTH(NUM_SLOTS)
  ) u_sync_busy (
      .clk  (clk_mesh),
      .rst_n(rst_mesh_n),
      .d    (tile_busy),
      .q    (tile_busy_sync)
  );

  // Bundle the AXI ports for the two sides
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
      .drain_tick      (drain_tick),
      .s_axi           (initiator_port),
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
      .m_axi          (target_port),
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
      .drain_toggle (drain_toggle),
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

  // Pace the counts out as one pulse a cycle
  always_ff @(posedge clk_mesh) begin
    if (!rst_mesh_n) begin
      decerr_pending <= '0;
      slverr_pending <= '0;
    end else begin
      decerr_pending <= decerr_pending + PENDING_W'(g_events[0].decerr_count) +
          PENDING_W'(g_events[1].decerr_count) - PENDING_W'(decerr_pending != '0);
      slverr_pending <= slverr_pending + PENDING_W'(g_events[0].slverr_count) +
          PENDING_W'(g_events[1].slverr_count) - PENDING_W'(slverr_pending != '0);
    end
  end

  // Register the events
  // The timeout and late-response events are decided late in the mesh cycle,
  // so they reach the counters one cycle after the event.
  always_ff @(posedge clk_mesh) begin
    if (!rst_mesh_n) begin
      events <= '0;
    end else begin
      events.decerr <= (decerr_pending != '0);
      events.slverr <= (slverr_pending != '0);
      events.timeout <= timeout_event;
      events.late_response <= late_event;
    end
  end

endmodule
