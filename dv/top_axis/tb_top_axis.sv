// Top testbench of the stream build

module tb_top_axis;
  timeunit 1ps; timeprecision 1ps;

  import tb_top_axis_pkg::*;
  import tb_top_axis_agent_pkg::*;
  import tb_top_axis_env_pkg::*;
  import tb_top_axis_test_pkg::*;

  localparam int unsigned MESH_HALF_PERIOD = 938;
  localparam int unsigned TILE_HALF_PERIOD = 1250;

  logic clk_mesh = 1'b0;
  logic rst_mesh_n;
  logic [NT-1:0] clk_tile = '0;
  logic [NT-1:0] rst_tile_n;
  logic [NT-1:0] irq;
  logic [NT-1:0] fuse_tile_dead;
  logic [(MESH_X-1)*MESH_Y-1:0] fuse_link_dead_h;
  logic [MESH_X*(MESH_Y-1)-1:0] fuse_link_dead_v;

  logic [NT-1:0][63:0] s_axis_tdata;
  logic [NT-1:0][7:0] s_axis_tkeep;
  logic [NT-1:0] s_axis_tlast;
  logic [NT-1:0][7:0] s_axis_tdest;
  logic [NT-1:0][3:0] s_axis_tid;
  logic [NT-1:0] s_axis_tvalid;
  logic [NT-1:0] s_axis_tready;
  logic [NT-1:0][63:0] m_axis_tdata;
  logic [NT-1:0][7:0] m_axis_tkeep;
  logic [NT-1:0] m_axis_tlast;
  logic [NT-1:0][7:0] m_axis_tdest;
  logic [NT-1:0][3:0] m_axis_tid;
  logic [NT-1:0] m_axis_tuser;
  logic [NT-1:0] m_axis_tvalid;
  logic [NT-1:0] m_axis_tready;
  logic [NT-1:0] s_apb_psel;
  logic [NT-1:0] s_apb_penable;
  logic [NT-1:0] s_apb_pwrite;
  logic [NT-1:0][11:0] s_apb_paddr;
  logic [NT-1:0][31:0] s_apb_pwdata;
  logic [NT-1:0][31:0] s_apb_prdata;
  logic [NT-1:0] s_apb_pready;
  logic [NT-1:0] s_apb_pslverr;

  // Mesh clock near 533 MHz
  always #(MESH_HALF_PERIOD) clk_mesh = ~clk_mesh;

  always @(posedge clk_mesh) tb_clock::mesh_cycle++;

  // Tile clocks at 400 MHz with their own phase and a small offset, so
  // that every crossing sees drifting edges
  for (genvar t = 0; t < NT; t++) begin : g_clock
    initial begin
      #($urandom_range(0, 2 * TILE_HALF_PERIOD));
      forever #(TILE_HALF_PERIOD + (t % 3)) clk_tile[t] = ~clk_tile[t];
    end
  end

  tb_top_axis_mesh_if #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y)
  ) mesh (
      .clk(clk_mesh)
  );

  // Start both domains in reset
  initial mesh.rst_n = 1'b0;

  assign rst_mesh_n = mesh.rst_n;
  assign fuse_tile_dead = mesh.fuse_tile_dead;
  assign fuse_link_dead_h = mesh.fuse_link_dead_h;
  assign fuse_link_dead_v = mesh.fuse_link_dead_v;

  // Join the tile ports to the flat arrays
  tile_vif_t tile_vifs[NT];

  for (genvar t = 0; t < NT; t++) begin : g_tile
    tb_top_axis_tile_if port (
        .clk       (clk_tile[t]),
        .rst_mesh_n(rst_mesh_n)
    );

    initial begin
      port.rst_n   = 1'b0;
      tile_vifs[t] = port;
    end

    assign rst_tile_n[t] = port.rst_n;
    assign port.irq = irq[t];
    assign s_axis_tdata[t] = port.s_tdata;
    assign s_axis_tkeep[t] = port.s_tkeep;
    assign s_axis_tlast[t] = port.s_tlast;
    assign s_axis_tdest[t] = port.s_tdest;
    assign s_axis_tid[t] = port.s_tid;
    assign s_axis_tvalid[t] = port.s_tvalid;
    assign port.s_tready = s_axis_tready[t];
    assign port.m_tdata = m_axis_tdata[t];
    assign port.m_tkeep = m_axis_tkeep[t];
    assign port.m_tlast = m_axis_tlast[t];
    assign port.m_tdest = m_axis_tdest[t];
    assign port.m_tid = m_axis_tid[t];
    assign port.m_tuser = m_axis_tuser[t];
    assign port.m_tvalid = m_axis_tvalid[t];
    assign m_axis_tready[t] = port.m_tready;
    assign s_apb_psel[t] = port.psel;
    assign s_apb_penable[t] = port.penable;
    assign s_apb_pwrite[t] = port.pwrite;
    assign s_apb_paddr[t] = port.paddr;
    assign s_apb_pwdata[t] = port.pwdata;
    assign port.prdata = s_apb_prdata[t];
    assign port.pready = s_apb_pready[t];
    assign port.pslverr = s_apb_pslverr[t];
  end

  lnc_mesh_axis #(
      .MESH_X          (MESH_X),
      .MESH_Y          (MESH_Y),
      .FLIT_W          (FLIT_W),
      .NUM_VC          (NORMAL_VCS),
      .VC_DEPTH        (NORMAL_DEPTH),
      .STREAM_CHANNELS (CHANNELS),
      .SEGMENT_FLITS   (SEGMENT_FLITS),
      .CHANNEL_SEGMENTS(CHANNEL_SEGMENTS)
  ) dut (
      .clk_mesh        (clk_mesh),
      .rst_mesh_n      (rst_mesh_n),
      .clk_tile        (clk_tile),
      .rst_tile_n      (rst_tile_n),
      .s_axis_tdata    (s_axis_tdata),
      .s_axis_tkeep    (s_axis_tkeep),
      .s_axis_tlast    (s_axis_tlast),
      .s_axis_tdest    (s_axis_tdest),
      .s_axis_tid      (s_axis_tid),
      .s_axis_tvalid   (s_axis_tvalid),
      .s_axis_tready   (s_axis_tready),
      .m_axis_tdata    (m_axis_tdata),
      .m_axis_tkeep    (m_axis_tkeep),
      .m_axis_tlast    (m_axis_tlast),
      .m_axis_tdest    (m_axis_tdest),
      .m_axis_tid      (m_axis_tid),
      .m_axis_tuser    (m_axis_tuser),
      .m_axis_tvalid   (m_axis_tvalid),
      .m_axis_tready   (m_axis_tready),
      .s_apb_psel      (s_apb_psel),
      .s_apb_penable   (s_apb_penable),
      .s_apb_pwrite    (s_apb_pwrite),
      .s_apb_paddr     (s_apb_paddr),
      .s_apb_pwdata    (s_apb_pwdata),
      .s_apb_prdata    (s_apb_prdata),
      .s_apb_pready    (s_apb_pready),
      .s_apb_pslverr   (s_apb_pslverr),
      .irq             (irq),
      .fuse_tile_dead  (fuse_tile_dead),
      .fuse_link_dead_h(fuse_link_dead_h),
      .fuse_link_dead_v(fuse_link_dead_v)
  );

  // Link ports of every tile, by receiving tile and mesh index (0 N, 1 E, 2 S, 3 W)
  // The sender's word is checked at the falling edge and a cut is forced before
  // the receiver captures it at the next rising edge.
  for (genvar y = 0; y < MESH_Y; y++) begin : g_link_row
    for (genvar x = 0; x < MESH_X; x++) begin : g_link_column
      for (genvar p = 0; p < 4; p++) begin : g_port
        localparam int NX = x + (p == 1) - (p == 3);
        localparam int NY = y + (p == 2) - (p == 0);
        if (NX >= 0 && NY >= 0 && NX < MESH_X && NY < MESH_Y) begin : g_wire
          localparam int T = y * MESH_X + x;
          localparam int Q = (p + 2) % 4;
          logic [LINK_W-1:0] word;
          logic valid;
          bit cut_on = 0;

          assign word  = dut.g_row[NY].g_column[NX].u_tile.link_tx_word[Q];
          assign valid = dut.g_row[NY].g_column[NX].u_tile.link_tx_valid[Q];

          always @(negedge clk_mesh) begin
            if (!rst_mesh_n) begin
              if (cut_on) release dut.g_row[y].g_column[x].u_tile.link_rx_valid[p];
              cut_on = 0;
              link_force::cut[T][p] = 0;
              link_force::armed[T][p] = 0;
            end else if (!cut_on && valid === 1'b1) begin
              if (link_force::word(
                      T,
                      p,
                      lnc_pkg::link_ctl_t'(word[LINK_W-1-:lnc_pkg::LINK_CTL_W]),
                      word[lnc_pkg::CRC_W+:128]
                  )) begin
                force dut.g_row[y].g_column[x].u_tile.link_rx_valid[p] = 1'b0;
                cut_on = 1;
              end
            end
          end
        end
      end
    end
  end

  // Receiver of every tile: skips each cycle, and segments lost on request
  // A lost segment is poisoned as it is written, from its header to the end
  // of its parse, so the receiver discards it and later skips it.
  for (genvar y = 0; y < MESH_Y; y++) begin : g_recv_row
    for (genvar x = 0; x < MESH_X; x++) begin : g_recv_column
      localparam int T = y * MESH_X + x;

      always @(posedge clk_mesh) begin
        if (!rst_mesh_n) recv_watch::backlog[T] = 0;
        else
          recv_watch::skip_cycle(
              T, $countones(dut.g_row[y].g_column[x].u_tile.u_ni.u_mesh.u_recv.skip)
          );
      end

      initial begin
        forever begin
          @(posedge clk_mesh);
          if (recv_watch::poison_on[T] && rst_mesh_n &&
              dut.g_row[y].g_column[x].u_tile.u_ni.u_mesh.u_recv.hdr_data_ok) begin
            recv_watch::poison_busy[T] = 1;
            @(negedge clk_mesh);
            force dut.g_row[y].g_column[x].u_tile.u_ni.u_mesh.u_recv.wr_poison = 1'b1;
            recv_watch::poisoned[T]++;
            wait (dut.g_row[y].g_column[x].u_tile.u_ni.u_mesh.u_recv.parse == 3'd0);
            @(negedge clk_mesh);
            release dut.g_row[y].g_column[x].u_tile.u_ni.u_mesh.u_recv.wr_poison;
            recv_watch::poison_busy[T] = 0;
          end
        end
      end
    end
  end

`define LNC_CREDIT_ROUTER(y, x) dut.g_row[y].g_column[x].u_tile.u_core.u_router
`define LNC_CREDIT_CLK clk_mesh
`define LNC_CREDIT_RST_N rst_mesh_n
`define LNC_CREDIT_NVC (lnc_pkg::NUM_CLASSES * (NORMAL_VCS + lnc_pkg::NUM_RVC_DEFAULT))
`include "lnc_credit_links.svh"
`undef LNC_CREDIT_ROUTER
`undef LNC_CREDIT_CLK
`undef LNC_CREDIT_RST_N
`undef LNC_CREDIT_NVC

  // Run the selected test
  initial begin
    string name;
    top_env env;
    top_tests tests;
    int unsigned value;
    int failures;
    string verdict;
    if (!$value$plusargs("test=%s", name)) name = "smoke";
    if (!$value$plusargs("name=%s", verdict)) verdict = {"top_axis_", name};
    if ($value$plusargs("messages=%d", value)) top_config::messages = value;
    if ($value$plusargs("watchdog=%d", value)) top_config::watchdog = value;
    if ($test$plusargs("short_bounds")) top_config::short_bounds = 1;
    $display("test top_axis_%s on a %0d x %0d mesh, FLIT_W %0d, NUM_VC %0d, VC_DEPTH %0d", name,
             MESH_X, MESH_Y, FLIT_W, NORMAL_VCS, NORMAL_DEPTH);
    tb_clock::seed = $get_initial_random_seed();
    #1;
    env   = new(name, tile_vifs, mesh);
    tests = new(env);
    tests.run();
    failures = env.finish();
    if (failures != 0) begin
      $fatal(1, "FAIL %s: %0d errors at mesh cycle %0d, seed %0d", verdict, failures,
             tb_clock::mesh_cycle, tb_clock::seed);
    end
    $display("ran %0d mesh cycles", tb_clock::mesh_cycle);
    $display("PASS %s", verdict);
    $finish;
  end

endmodule
