// Buffer test throughput cost on a router mesh

`ifndef TB_BIST_COST_X
`define TB_BIST_COST_X 8
`endif
`ifndef TB_BIST_COST_Y
`define TB_BIST_COST_Y 8
`endif

module tb_bist_cost #(
    parameter int unsigned MESH_X = `TB_BIST_COST_X,
    parameter int unsigned MESH_Y = `TB_BIST_COST_Y,
    parameter int unsigned FLIT_W = 64,
    parameter int unsigned NUM_VC = lnc_pkg::NUM_VC_DEFAULT,
    parameter int unsigned NUM_RVC = lnc_pkg::NUM_RVC_DEFAULT,
    parameter int unsigned VC_DEPTH = lnc_pkg::VC_DEPTH_DEFAULT,
    parameter int unsigned RVC_DEPTH = lnc_pkg::RVC_DEPTH_DEFAULT
);
  import lnc_pkg::*;
  import tb_mesh_pkg::*;

  localparam int unsigned TILES = MESH_X * MESH_Y;
  localparam int unsigned LINK_W = link_word_w(FLIT_W);
  localparam int unsigned NVC = NUM_CLASSES * (NUM_VC + NUM_RVC);
  localparam real LOSS_LIMIT = 0.03;

  tb_mesh_if bus ();

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  mesh_cfg_t cfg = MESH_CFG_RESET;

  always #5 clk = ~clk;

  assign bus.clk   = clk;
  assign bus.rst_n = rst_n;

  logic [3:0] link_tx_valid[TILES];
  logic [3:0][LINK_W-1:0] link_tx_word[TILES];
  logic [3:0] link_dead[TILES];
  logic [3:0] mesh_edge[TILES];
  router_events_t events[TILES];
  longint spare_cycles = 0;

  for (genvar y = 0; y < MESH_Y; y++) begin : g_row
    for (genvar x = 0; x < MESH_X; x++) begin : g_column
      localparam int unsigned TILE = y * MESH_X + x;
      localparam logic [3:0] INTERIOR = {x > 0, y < MESH_Y - 1, x < MESH_X - 1, y > 0};

      lnc_flit_if #(.FLIT_W(FLIT_W)) inject ();
      lnc_credit_if inject_credit ();
      lnc_flit_if #(.FLIT_W(FLIT_W)) eject ();
      lnc_credit_if eject_credit ();
      logic [3:0] link_rx_valid;
      logic [3:0][LINK_W-1:0] link_rx_word;
      logic [3:0][3:0] neighbor_edge;
      coord_t tile;
      fault_map_t fault_map;
      logic router_dead;
      logic [NUM_PORTS-1:0][2:0] slot_spares_free;
      logic [NUM_PORTS-1:0][7:0] slot_retired;
      logic [NUM_PORTS-1:0] slot_port_failed;
      logic [NUM_PORTS-1:0][NVC-1:0][DEPTH_W-1:0] vc_depths;

      assign tile.x = COORD_W'(x);
      assign tile.y = COORD_W'(y);

      // Join the local ports to the sources and sinks
      assign inject.valid = bus.inject_valid[TILE];
      assign inject.sb = bus.inject_sb[TILE];
      assign inject.data = bus.inject_data[TILE][FLIT_W-1:0];
      assign eject_credit.msg = bus.eject_credit[TILE];
      assign bus.inject_credit[TILE] = inject_credit.msg;
      assign bus.eject_valid[TILE] = eject.valid;
      assign bus.eject_sb[TILE] = eject.sb;
      assign bus.eject_data[TILE] = FLIT_W_MAX'(eject.data);

      // Fuse the mesh edge
      // A missing neighbor shows all four of its links dead, and a live one
      // shows its own edge links.
      assign mesh_edge[TILE] = ~INTERIOR;
      assign neighbor_edge[0] = (y > 0) ? mesh_edge[(y>0)?TILE-MESH_X:TILE] : 4'hf;
      assign neighbor_edge[1] = (x < MESH_X - 1) ? mesh_edge[(x<MESH_X-1)?TILE+1:TILE] : 4'hf;
      assign neighbor_edge[2] = (y < MESH_Y - 1) ? mesh_edge[(y<MESH_Y-1)?TILE+MESH_X:TILE] : 4'hf;
      assign neighbor_edge[3] = (x > 0) ? mesh_edge[(x>0)?TILE-1:TILE] : 4'hf;

      // Join the links to the neighbors and idle the edges
      if (y > 0) begin : g_north
        assign link_rx_valid[0] = link_tx_valid[TILE-MESH_X][2];
        assign link_rx_word[0]  = link_tx_word[TILE-MESH_X][2];
      end else begin : g_north_edge
        assign link_rx_valid[0] = 1'b0;
        assign link_rx_word[0]  = '0;
      end
      if (x < MESH_X - 1) begin : g_east
        assign link_rx_valid[1] = link_tx_valid[TILE+1][3];
        assign link_rx_word[1]  = link_tx_word[TILE+1][3];
      end else begin : g_east_edge
        assign link_rx_valid[1] = 1'b0;
        assign link_rx_word[1]  = '0;
      end
      if (y < MESH_Y - 1) begin : g_south
        assign link_rx_valid[2] = link_tx_valid[TILE+MESH_X][0];
        assign link_rx_word[2]  = link_tx_word[TILE+MESH_X][0];
      end else begin : g_south_edge
        assign link_rx_valid[2] = 1'b0;
        assign link_rx_word[2]  = '0;
      end
      if (x > 0) begin : g_west
        assign link_rx_valid[3] = link_tx_valid[TILE-1][1];
        assign link_rx_word[3]  = link_tx_word[TILE-1][1];
      end else begin : g_west_edge
        assign link_rx_valid[3] = 1'b0;
        assign link_rx_word[3]  = '0;
      end

      lnc_router #(
          .FLIT_W   (FLIT_W),
          .MESH_X   (MESH_X),
          .MESH_Y   (MESH_Y),
          .NUM_VC   (NUM_VC),
          .NUM_RVC  (NUM_RVC),
          .VC_DEPTH (VC_DEPTH),
          .RVC_DEPTH(RVC_DEPTH)
      ) u_router (
          .clk                    (clk),
          .rst_n                  (rst_n),
          .tile                   (tile),
          .cfg                    (cfg),
          .fuse_tile_dead         (1'b0),
          .fuse_link_dead         (~INTERIOR),
          .fuse_neighbor_dead     (~INTERIOR),
          .fuse_neighbor_link_dead(neighbor_edge),
          .soft_link_dead         (4'b0),
          .fault_map              (fault_map),
          .router_dead            (router_dead),
          .events                 (events[TILE]),
          .link_dead              (link_dead[TILE]),
          .slot_spares_free       (slot_spares_free),
          .slot_retired           (slot_retired),
          .slot_port_failed       (slot_port_failed),
          .vc_depths              (vc_depths),
          .link_rx_valid          (link_rx_valid),
          .link_rx_word           (link_rx_word),
          .link_tx_valid          (link_tx_valid[TILE]),
          .link_tx_word           (link_tx_word[TILE]),
          .inject                 (inject),
          .inject_credit          (inject_credit),
          .eject                  (eject),
          .eject_credit           (eject_credit)
      );

      // Check that a fault-free mesh never retires a slot or loses a link
      logic [3:0] link_errors;
      logic [NUM_PORTS-1:0] slot_errors;

      assign link_errors = (events[TILE].crc_error | events[TILE].replay |
                            events[TILE].link_died | link_dead[TILE]) & INTERIOR;
      assign slot_errors = events[TILE].corrected | events[TILE].poisoned |
          events[TILE].port_failed | events[TILE].slot_retired | slot_port_failed;

      // Count the cycles in which a slot test holds a spare
      always @(posedge clk) begin
        if (rst_n) begin
          for (int p = 0; p < NUM_PORTS; p++) begin
            if (slot_spares_free[p] < 3'(SPARE_SLOTS)) spare_cycles++;
          end
        end
      end

      a_links_clean :
      assert property (@(posedge clk) disable iff (!rst_n) link_errors == '0)
      else $error("tile %0d: interior link error, events %p", TILE, events[TILE]);

      a_slots_clean :
      assert property (@(posedge clk) disable iff (!rst_n) slot_errors == '0)
      else $error("tile %0d: slot error in a fault-free mesh, events %p", TILE, events[TILE]);
    end
  end

`define TB_BIST_COST_ROUTER(y, x) g_row[y].g_column[x].u_router

  // Check the credit invariant of every link in both directions
  // The taps are those of the credit checker of dv/checkers, which binds to
  // the router mesh testbench only.
  for (genvar y = 0; y < MESH_Y; y++) begin : g_credit_row
    for (genvar x = 0; x < MESH_X; x++) begin : g_credit_column
      for (genvar m = 0; m < lnc_pkg::NUM_MESH_PORTS; m++) begin : g_link
        localparam int NEIGHBOR_X = (m == 1) ? x + 1 : (m == 3) ? x - 1 : x;
        localparam int NEIGHBOR_Y = (m == 0) ? y - 1 : (m == 2) ? y + 1 : y;
        localparam int OUT_PORT = m + 1;
        localparam int IN_PORT = (m + 2) % lnc_pkg::NUM_MESH_PORTS + 1;

        if (NEIGHBOR_X >= 0 && NEIGHBOR_X < MESH_X && NEIGHBOR_Y >= 0 && NEIGHBOR_Y < MESH_Y) begin : g_neighbor
          logic [NVC-1:0] granted;
          logic [NVC-1:0] returned;
          logic [NVC-1:0] grown;
          logic [NVC-1:0] given;

          for (genvar v = 0; v < NVC; v++) begin : g_vc
            assign granted[v] = `TB_BIST_COST_ROUTER(y, x).u_xbar.g_out[OUT_PORT].u_out.g_vc[v].granted;
            assign returned[v] = `TB_BIST_COST_ROUTER(y, x).u_xbar.g_out[OUT_PORT].u_out.g_vc[v].returned;
            assign grown[v] = `TB_BIST_COST_ROUTER(y, x).u_xbar.g_out[OUT_PORT].u_out.g_vc[v].grow;
            assign given[v] = `TB_BIST_COST_ROUTER(y, x).u_xbar.g_out[OUT_PORT].u_out.g_vc[v].give;
          end

          lnc_credit_link_chk #(
              .NVC (NVC),
              .LINK($sformatf("link (%0d,%0d) port %0d", x, y, OUT_PORT))
          ) u_credit_chk (
              .clk     (clk),
              .rst_n   (rst_n),
              .enable  (!`TB_BIST_COST_ROUTER(y, x).link_dead[m] && !`TB_BIST_COST_ROUTER(NEIGHBOR_Y, NEIGHBOR_X).link_dead[(m+2)%4]),
              .granted (granted),
              .returned(returned),
              .grown   (grown),
              .given   (given),
              .counter (`TB_BIST_COST_ROUTER(y, x).u_xbar.g_out[OUT_PORT].u_out.counter),
              .written (`TB_BIST_COST_ROUTER(NEIGHBOR_Y, NEIGHBOR_X).g_input[IN_PORT].u_ibuf.write_valid),
              .occupied(`TB_BIST_COST_ROUTER(NEIGHBOR_Y, NEIGHBOR_X).g_input[IN_PORT].u_ibuf.count),
              .depth   (`TB_BIST_COST_ROUTER(NEIGHBOR_Y, NEIGHBOR_X).g_input[IN_PORT].u_ibuf.depth),
              .message (`TB_BIST_COST_ROUTER(NEIGHBOR_Y, NEIGHBOR_X).g_input[IN_PORT].u_ibuf.credit_msg),
              .yield_valid(`TB_BIST_COST_ROUTER(NEIGHBOR_Y, NEIGHBOR_X).g_input[IN_PORT].u_ibuf.yield_valid),
              .yield_vc(`TB_BIST_COST_ROUTER(NEIGHBOR_Y, NEIGHBOR_X).g_input[IN_PORT].u_ibuf.yield_vc)
          );
        end
      end
    end
  end

`undef TB_BIST_COST_ROUTER

  tb_mesh_env env;
  bit reseed = 0;
  int unsigned seed;

  // Sample outputs at the edge and drive inputs half a cycle later
  // The driving process is reseeded before each run, so the runs with and
  // without the buffer test offer the same packets in the same cycles.
  always @(posedge clk) if (env != null) env.sample_outputs();

  always @(negedge clk) begin
    if (reseed) begin
      process::self().srandom(seed);
      reseed = 0;
    end
    if (env != null) env.drive_inputs();
  end

  // One measured run
  task automatic measure(bit bist_on, int unsigned period, int unsigned load_ppt, int unsigned warmup,
                         int unsigned window, string name, output real accepted, output real generated,
                         output real latency);
    tb_mesh_config mesh_cfg;

    // Reset with the run's configuration
    env = null;
    rst_n = 1'b0;
    for (int unsigned t = 0; t < MAX_TILES; t++) begin
      bus.inject_valid[t] = 1'b0;
      bus.inject_sb[t] = '0;
      bus.inject_data[t] = '0;
      bus.eject_credit[t] = '0;
    end
    cfg = MESH_CFG_RESET;
    cfg.bist_enable = bist_on;
    cfg.bist_period = 16'(period);
    repeat (10) @(posedge clk);
    mesh_cfg = new(MESH_X, MESH_Y, FLIT_W, NUM_VC, NUM_RVC, VC_DEPTH, RVC_DEPTH);
    env = new(mesh_cfg, bus, name);
    env.limit = longint'(warmup) + longint'(window) + 4 * longint'(period) + 40_000;
    env.report_period = 5_000;
    env.min_length = 4;
    env.max_length = 4;
    env.allow_self = 0;
    env.random_qos = 0;
    env.budget = -1;
    reseed = 1;
    @(negedge clk) rst_n = 1'b1;
    repeat (32) @(posedge clk);
    env.running = 1;
    $display("[%0d] %s: BIST %s, BIST_PERIOD %0d, load %0.3f on %s", env.cycle, name, bist_on ? "on" : "off",
             period, load_ppt / 1000.0, mesh_cfg.describe());

    // Warm up, then count ejected flits over the window
    env.rate_ppm = load_ppt * 1000 / 4;
    env.board.window_start = env.cycle + longint'(warmup);
    env.board.window_end = env.cycle + longint'(warmup) + longint'(window);
    env.board.window_flits = 0;
    env.board.window_offered = 0;
    env.board.window_packets = 0;
    env.board.window_latency = 0;
    env.generate_on = 1;
    spare_cycles = 0;
    while (env.cycle <= env.board.window_end) @(posedge clk);
    generated = real'(env.board.window_offered) / (real'(window) * TILES);
    accepted = real'(env.board.window_flits) / (real'(window) * TILES);
    latency = env.board.window_packets != 0 ? real'(env.board.window_latency) / env.board.window_packets : 0.0;
    $display("[%0d] %s: BIST %s: generated %0.4f accepted %0.4f flits/node/cycle, mean latency %0.1f cycles",
             env.cycle, name, bist_on ? "on" : "off", generated, accepted, latency);
    $display("[%0d] %s: %0d pool cycles with a spare in use by a slot test", env.cycle, name, spare_cycles);
    if (bist_on && spare_cycles == 0) tb_mesh_log::fail("no slot test ran while the buffer test was on");
    if (!bist_on && spare_cycles != 0) tb_mesh_log::fail("a spare was in use while the buffer test was off");

    // Let the last slot test end, then drain and check every credit home
    env.generate_on = 0;
    cfg.bist_enable = 1'b0;
    repeat (period + 400) @(posedge clk);
    env.drain(1);
  endtask

  initial begin
    string name;
    int unsigned period;
    int unsigned load_ppt;
    int unsigned warmup;
    int unsigned window;
    real accepted_off;
    real accepted_on;
    real generated_off;
    real generated_on;
    real latency_off;
    real latency_on;
    real loss;

    if (!$value$plusargs("name=%s", name)) name = "bist_cost";
    if (!$value$plusargs("period=%d", period)) period = 1024;
    if (!$value$plusargs("load=%d", load_ppt)) load_ppt = 300;
    if (!$value$plusargs("warmup=%d", warmup)) warmup = 2000;
    if (!$value$plusargs("window=%d", window)) window = 20000;
    seed = $urandom();

    // Measure the same traffic without and with the buffer test
    measure(0, period, load_ppt, warmup, window, name, accepted_off, generated_off, latency_off);
    measure(1, period, load_ppt, warmup, window, name, accepted_on, generated_on, latency_on);
    if (generated_on != generated_off) begin
      tb_mesh_log::fail($sformatf("the two runs offered different loads, %0.4f and %0.4f", generated_off,
                                  generated_on));
    end

    loss = accepted_off > 0.0 ? (accepted_off - accepted_on) / accepted_off : 1.0;
    $display("FIGURE bist_cost_%0dx%0d BIST off %0.4f, BIST_PERIOD %0d %0.4f flits/node/cycle, loss %0.2f%% (limit %0.0f%%), latency %0.1f and %0.1f cycles",
             MESH_X, MESH_Y, accepted_off, period, accepted_on, 100.0 * loss, 100.0 * LOSS_LIMIT, latency_off,
             latency_on);
    if (loss > LOSS_LIMIT) begin
      tb_mesh_log::fail($sformatf("the buffer test costs %0.2f%% of the accepted throughput, limit %0.0f%%",
                                  100.0 * loss, 100.0 * LOSS_LIMIT));
    end

    if (tb_mesh_log::errors != 0) begin
      $display("FAIL %s", name);
      $fatal(1, "%s: %0d errors", name, tb_mesh_log::errors);
    end
    $display("PASS %s", name);
    $finish;
  end
endmodule
