// Fault manager testbench

module tb_lnc_fmgr;
  import lnc_pkg::*;

  localparam int FLIT_W = 64;
  localparam int LINK_W = link_word_w(FLIT_W);
  localparam int ROUTERS = 3;
  localparam int MESH_X = ROUTERS;
  localparam int MESH_Y = 3;
  localparam int NORTH = 0;
  localparam int EAST = 1;
  localparam int SOUTH = 2;
  localparam int WEST = 3;
  localparam int WATCHDOG_CYCLES = 60000;
  localparam int HEARTBEAT = 40;
  localparam int NOTICE_CYCLES = 32;

  // Propagation bounds of the specification, in cycles from the cause
  localparam int OWN_BOUND = 1;
  localparam int NEAR_BOUND = 8;
  localparam int FAR_BOUND = HEARTBEAT + 16;
  localparam int ROUTER_BOUND = 16;
  localparam int HOP_BOUND = 8;

  logic clk = 1'b0;
  logic rst_n;
  longint cycle = 0;
  int errors = 0;
  string test_name;
  mesh_cfg_t cfg;

  always #5 clk = ~clk;

  // Routers sit in the middle row, with modelled neighbors above and below
  function automatic coord_t tile_of(int r);
    return coord_t'{y: 4'd1, x: COORD_W'(r)};
  endfunction

  // Fault-state message of one router's record
  function automatic circ_msg_t record_msg(coord_t router, logic router_dead, logic [3:0] links);
    fstate_msg_t message;
    message = '0;
    message.op = CIRC_FSTATE;
    message.router = router;
    message.state.router_dead = router_dead;
    message.state.link_dead = links;
    return circ_msg_t'(message);
  endfunction

  // Mesh edge links of a router of the 3 x 3 mesh
  function automatic logic [3:0] edge_links(coord_t router);
    return {router.x == 0, router.y == MESH_Y - 1, router.x == MESH_X - 1, router.y == 0};
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "FAIL fmgr_%s: watchdog expired after %0d cycles", test_name, cycle);
    end
  end

  // Stimulus and observation of each router
  logic [ROUTERS-1:0] fuse_tile_dead;
  logic [ROUTERS-1:0][3:0] fuse_link_dead;
  logic [ROUTERS-1:0][3:0] fuse_neighbor_dead;
  logic [ROUTERS-1:0][3:0][3:0] fuse_neighbor_link_dead;
  logic [ROUTERS-1:0][3:0] soft_link_dead;
  logic [ROUTERS-1:0][NUM_PORTS-1:0] port_failed;
  logic [ROUTERS-1:0][3:0] model_link_dead;
  logic [ROUTERS-1:0][3:0] link_dead;
  logic [ROUTERS-1:0][3:0] force_dead;
  logic [ROUTERS-1:0] router_dead;
  logic [ROUTERS-1:0][3:0] link_died;
  fault_map_t [ROUTERS-1:0] map;
  fstate_t [ROUTERS-1:0] far_record;
  logic [ROUTERS-1:0] changed;
  circ_msg_t [ROUTERS-1:0][3:0] model_rx_msg;
  logic [ROUTERS-1:0][3:0] model_tx_ready;
  circ_msg_t [ROUTERS-1:0][3:0] tx_msg;
  logic [ROUTERS-1:0][3:0] tx_ready;
  logic [ROUTERS-1:0][3:0] wire_cut;

  // Link words between the routers, east ports toward west ports
  logic [ROUTERS-1:0][3:0] wire_valid;
  logic [ROUTERS-1:0][3:0][LINK_W-1:0] wire_word;

  for (genvar r = 0; r < ROUTERS; r++) begin : g_router
    lnc_circ_if rx_if[NUM_MESH_PORTS] ();
    lnc_circ_if tx_if[NUM_MESH_PORTS] ();
    lnc_fault_if faults ();

    for (genvar m = 0; m < NUM_MESH_PORTS; m++) begin : g_port
      assign tx_msg[r][m]   = tx_if[m].msg;
      assign tx_ready[r][m] = tx_if[m].ready;

      if (m == NORTH || m == SOUTH) begin : g_model
        // Modelled neighbor: the testbench sends and takes messages
        assign rx_if[m].msg = model_rx_msg[r][m];
        assign tx_if[m].ready = model_tx_ready[r][m];
        assign link_dead[r][m] = model_link_dead[r][m];
      end else begin : g_real
        lnc_flit_if #(.FLIT_W(FLIT_W)) tx_flit ();
        lnc_flit_if #(.FLIT_W(FLIT_W)) rx_flit ();
        lnc_credit_if tx_credit ();
        lnc_credit_if tx_answer ();
        lnc_credit_if rx_credit ();
        lnc_link_ctl_if ctl ();
        logic rx_valid;
        logic [LINK_W-1:0] rx_word;

        assign tx_flit.valid = 1'b0;
        assign tx_flit.sb = '0;
        assign tx_flit.data = '0;
        assign tx_credit.msg = '0;
        assign tx_answer.msg = '0;
        assign ctl.force_dead = force_dead[r][m];
        assign link_dead[r][m] = ctl.dead;

        // Join the neighbor's opposite port, or nothing at the chain ends
        if (m == EAST && r < ROUTERS - 1) begin : g_join
          assign rx_valid = wire_valid[r+1][WEST] && !wire_cut[r][m];
          assign rx_word  = wire_word[r+1][WEST];
        end else if (m == WEST && r > 0) begin : g_join
          assign rx_valid = wire_valid[r-1][EAST] && !wire_cut[r][m];
          assign rx_word  = wire_word[r-1][EAST];
        end else begin : g_end
          assign rx_valid = 1'b0;
          assign rx_word  = '0;
        end

        lnc_link #(
            .FLIT_W(FLIT_W)
        ) u_link (
            .clk      (clk),
            .rst_n    (rst_n),
            .cfg      (cfg),
            .tx_valid (wire_valid[r][m]),
            .tx_word  (wire_word[r][m]),
            .rx_valid (rx_valid),
            .rx_word  (rx_word),
            .tx_flit  (tx_flit),
            .tx_credit(tx_credit),
            .tx_answer(tx_answer),
            .tx_circ  (tx_if[m]),
            .rx_flit  (rx_flit),
            .rx_credit(rx_credit),
            .rx_circ  (rx_if[m]),
            .ctl      (ctl)
        );
      end
    end

    lnc_fmgr #(
        .MESH_X(MESH_X),
        .MESH_Y(MESH_Y)
    ) u_fmgr (
        .clk                    (clk),
        .rst_n                  (rst_n),
        .tile                   (tile_of(r)),
        .fuse_tile_dead         (fuse_tile_dead[r]),
        .fuse_link_dead         (fuse_link_dead[r]),
        .fuse_neighbor_dead     (fuse_neighbor_dead[r]),
        .fuse_neighbor_link_dead(fuse_neighbor_link_dead[r]),
        .soft_link_dead         (soft_link_dead[r]),
        .link_dead              (link_dead[r]),
        .port_failed            (port_failed[r]),
        .force_dead             (force_dead[r]),
        .rx_fstate              (rx_if),
        .tx_fstate              (tx_if),
        .faults                 (faults),
        .router_dead            (router_dead[r]),
        .link_died              (link_died[r])
    );

    assign map[r] = faults.map;
    assign changed[r] = faults.changed;
    assign far_record[r] = u_fmgr.records[0];
  end

  // Observation counters
  longint own_seen[ROUTERS][4];
  longint router_seen[ROUTERS][4];
  longint neighbor_seen[ROUTERS][16];
  int died_count[ROUTERS][4];
  int changed_count[ROUTERS];
  int model_sent[ROUTERS][4];
  int model_idle[ROUTERS][4];
  int model_far[ROUTERS][4];
  longint model_first[ROUTERS][4];
  fstate_t model_last[ROUTERS][4];

  // Record the cycle in which each map bit is first seen set
  always @(negedge clk) begin
    if (rst_n) begin
      for (int r = 0; r < ROUTERS; r++) begin
        for (int m = 0; m < 4; m++) begin
          if (map[r].own_dead[m] && own_seen[r][m] < 0) own_seen[r][m] = cycle;
          if (map[r].neighbor_router_dead[m] && router_seen[r][m] < 0) router_seen[r][m] = cycle;
        end
        for (int i = 0; i < 16; i++) begin
          if (map[r].neighbor_dead[i/4][i%4] && neighbor_seen[r][i] < 0)
            neighbor_seen[r][i] = cycle;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int r = 0; r < ROUTERS; r++) begin
        if (changed[r]) changed_count[r]++;
        for (int m = 0; m < 4; m++) begin
          if (link_died[r][m]) died_count[r][m]++;
          if ((m == NORTH || m == SOUTH) && tx_msg[r][m].op == CIRC_FSTATE
              && model_tx_ready[r][m]) begin
            fstate_msg_t message;
            message = fstate_msg_t'(tx_msg[r][m]);
            if (message.router == tile_of(r)) begin
              if (model_sent[r][m] == 0) model_first[r][m] = cycle;
              model_sent[r][m]++;
              model_last[r][m] = message.state;
            end
            if (message.state == {1'b0, edge_links(message.router)}) model_idle[r][m]++;
            if (message.router == coord_t'{y: 4'd0, x: 4'd0}) model_far[r][m]++;
          end
        end
      end
    end
  end

  function automatic void fail(string text);
    errors++;
    $error("[%0d] %s", cycle, text);
  endfunction

  function automatic void expect_true(bit condition, string text);
    if (!condition) fail(text);
  endfunction

  // Random ready toward the modelled neighbors
  always @(negedge clk) begin
    for (int r = 0; r < ROUTERS; r++) begin
      for (int m = 0; m < 4; m++) begin
        model_tx_ready[r][m] = $urandom_range(3) != 0;
      end
    end
  end

  // Fuses of a live chain: edge ports at both ends, live modelled neighbors
  task automatic clear_fuses();
    fuse_tile_dead = '0;
    fuse_link_dead = '0;
    fuse_neighbor_dead = '0;
    for (int r = 0; r < ROUTERS; r++) begin
      for (int m = 0; m < 4; m++) begin
        fuse_neighbor_link_dead[r][m] = edge_links(neighbor(tile_of(r), port_e'(m + 1)));
      end
    end
    fuse_link_dead[0][WEST] = 1'b1;
    fuse_neighbor_dead[0][WEST] = 1'b1;
    fuse_neighbor_link_dead[0][WEST] = '1;
    fuse_link_dead[ROUTERS-1][EAST] = 1'b1;
    fuse_neighbor_dead[ROUTERS-1][EAST] = 1'b1;
    fuse_neighbor_link_dead[ROUTERS-1][EAST] = '1;
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic reset();
    rst_n = 1'b0;
    soft_link_dead = '0;
    port_failed = '0;
    model_link_dead = '0;
    model_rx_msg = '0;
    wire_cut = '0;
    wait_cycles(4);
    rst_n = 1'b1;
    for (int r = 0; r < ROUTERS; r++) begin
      changed_count[r] = 0;
      for (int i = 0; i < 16; i++) neighbor_seen[r][i] = -1;
      for (int m = 0; m < 4; m++) begin
        own_seen[r][m] = -1;
        router_seen[r][m] = -1;
        died_count[r][m] = 0;
        model_sent[r][m] = 0;
        model_idle[r][m] = 0;
        model_far[r][m] = 0;
        model_first[r][m] = -1;
        model_last[r][m] = '0;
      end
    end
    $display("[%0d] reset released", cycle);
  endtask

  // Wait for a map bit and check the cycles it took from the cause
  task automatic wait_map(input int router, input int link, input string what, input int bound,
                          input longint start, output longint took);
    longint seen;
    longint limit;
    limit = start + bound + 200;
    seen  = -1;
    while (cycle <= limit && seen < 0) begin
      case (what)
        "own": seen = own_seen[router][link];
        "router": seen = router_seen[router][link];
        default: seen = neighbor_seen[router][link];
      endcase
      if (seen < 0) @(negedge clk);
    end
    took = seen - start;
    if (seen < 0) begin
      fail($sformatf(
           "router %0d: %s bit %0d not set %0d cycles after the cause",
           router,
           what,
           link,
           bound + 200
           ));
    end else begin
      $display("[%0d] router %0d sees %s %0d after %0d cycles (bound %0d)", cycle, router, what,
               link, took, bound);
      expect_true(took <= bound, $sformatf(
                  "router %0d: %s %0d took %0d cycles, bound %0d", router, what, link, took, bound
                  ));
    end
  endtask

  // Fuses at reset, the chain consistent, one router fused off at random
  task automatic test_boot();
    for (int round = 0; round < 6; round++) begin
      int dead_router;
      clear_fuses();
      dead_router = (round % 2 == 1) ? $urandom_range(ROUTERS - 1) : -1;
      for (int r = 0; r < ROUTERS; r++) begin
        for (int m = NORTH; m <= SOUTH; m += 2) begin
          fuse_link_dead[r][m] = $urandom_range(3) == 0;
          fuse_neighbor_dead[r][m] = $urandom_range(5) == 0;
          fuse_neighbor_link_dead[r][m] = 4'($urandom_range(15));
          if (fuse_neighbor_dead[r][m]) begin
            fuse_link_dead[r][m] = 1'b1;
            fuse_neighbor_link_dead[r][m] = '1;
          end
          fuse_neighbor_link_dead[r][m][m^2] = fuse_link_dead[r][m];
          fuse_neighbor_link_dead[r][m] |= edge_links(neighbor(tile_of(r), port_e'(m + 1)));
        end
      end
      if (dead_router >= 0) begin
        fuse_tile_dead[dead_router] = 1'b1;
        if (dead_router > 0) begin
          fuse_link_dead[dead_router-1][EAST] = 1'b1;
          fuse_neighbor_dead[dead_router-1][EAST] = 1'b1;
          fuse_neighbor_link_dead[dead_router-1][EAST] = '1;
        end
        if (dead_router < ROUTERS - 1) begin
          fuse_link_dead[dead_router+1][WEST] = 1'b1;
          fuse_neighbor_dead[dead_router+1][WEST] = 1'b1;
          fuse_neighbor_link_dead[dead_router+1][WEST] = '1;
        end
      end
      // Give each router its chain neighbors' fuses, as the mesh wiring does
      for (int r = 0; r < ROUTERS; r++) begin
        if (r > 0) begin
          fuse_neighbor_dead[r][WEST] = fuse_tile_dead[r-1];
          fuse_neighbor_link_dead[r][WEST] = fuse_link_dead[r-1] | {4{fuse_tile_dead[r-1]}};
        end
        if (r < ROUTERS - 1) begin
          fuse_neighbor_dead[r][EAST] = fuse_tile_dead[r+1];
          fuse_neighbor_link_dead[r][EAST] = fuse_link_dead[r+1] | {4{fuse_tile_dead[r+1]}};
        end
      end
      reset();
      wait_cycles(4 * HEARTBEAT);
      $display("[%0d] round %0d: fused router %0d", cycle, round, dead_router);
      for (int r = 0; r < ROUTERS; r++) begin
        logic [3:0] own;
        logic [3:0][3:0] expected_neighbor;
        own = fuse_link_dead[r] | {4{fuse_tile_dead[r]}};
        expected_neighbor = fuse_neighbor_link_dead[r];
        expect_true(map[r].own_dead == own, $sformatf(
                    "router %0d own_dead %b, fuses give %b", r, map[r].own_dead, own));
        expect_true(map[r].neighbor_router_dead == fuse_neighbor_dead[r], $sformatf(
                    "router %0d neighbor_router_dead %b, fuses give %b",
                    r,
                    map[r].neighbor_router_dead,
                    fuse_neighbor_dead[r]
                    ));
        expect_true(
            map[r].neighbor_dead == expected_neighbor, $sformatf(
            "router %0d neighbor_dead %h, fuses give %h", r, map[r].neighbor_dead, expected_neighbor
            ));
        expect_true(force_dead[r] == own, $sformatf(
                    "router %0d force_dead %b, fuses give %b", r, force_dead[r], own));
        expect_true(router_dead[r] == fuse_tile_dead[r], $sformatf(
                    "router %0d router_dead %b after reset", r, router_dead[r]));
        expect_true(changed_count[r] == 0, $sformatf(
                    "router %0d pulsed changed %0d times after a reset", r, changed_count[r]));
        for (int m = 0; m < 4; m++) begin
          bit own_sent;
          expect_true(died_count[r][m] == 0, $sformatf(
                      "router %0d counted a fused link %0d as a death", r, m));
          if (m == NORTH || m == SOUTH) begin
            own_sent = !own[m] && {fuse_tile_dead[r], own} != {1'b0, edge_links(tile_of(r))};
            expect_true((model_sent[r][m] != 0) == own_sent, $sformatf(
                        "router %0d sent its fused state toward %0d %0d times, expected %0d",
                        r, m, model_sent[r][m], own_sent));
            expect_true(model_idle[r][m] == 0, $sformatf(
                        "router %0d sent a record without a fuse toward %0d", r, m));
          end
        end
        for (int m = EAST; m <= WEST; m += 2) begin
          expect_true(link_dead[r][m] == own[m], $sformatf(
                      "router %0d link %0d dead %b, fused %b", r, m, link_dead[r][m], own[m]));
        end
      end
    end
  endtask

  // Check the common outcome of an own link dying at router r
  task automatic check_one_death(int r, int link, longint start);
    longint took;
    wait_map(r, link, "own", OWN_BOUND, start, took);
    wait_cycles(2);
    expect_true(died_count[r][link] == 1, $sformatf(
                "router %0d link %0d counted %0d deaths", r, link, died_count[r][link]));
    expect_true(changed_count[r] >= 1, $sformatf("router %0d did not pulse changed", r));
    expect_true(force_dead[r][link] || link_dead[r][link], $sformatf(
                "router %0d link %0d neither forced nor dead", r, link));
  endtask

  // One in-field cause at the middle router, seen by both neighbors
  task automatic test_causes();
    string causes[5] = '{"fault_set", "pool", "link", "report", "far"};
    foreach (causes[i]) begin
      longint start;
      longint took;
      int link;
      clear_fuses();
      reset();
      wait_cycles($urandom_range(60, 20));
      link  = $urandom_range(1) ? NORTH : SOUTH;
      start = cycle;
      $display("[%0d] cause %s on link %0d of router 1", cycle, causes[i], link);
      case (causes[i])
        "fault_set": soft_link_dead[1][link] = 1'b1;
        "pool": port_failed[1][link+1] = 1'b1;
        "link": model_link_dead[1][link] = 1'b1;
        "report": begin
          model_rx_msg[1][link] = record_msg(
              neighbor(tile_of(1), port_e'(link + 1)), 1'b0, 4'b0001 << (link ^ 2)
          );
          wait_cycles(1);
          model_rx_msg[1][link] = '0;
        end
        default: begin
          // A neighbor's other link, reported to this router only
          model_rx_msg[1][link] = record_msg(
              neighbor(tile_of(1), port_e'(link + 1)), 1'b0, 4'b0010
          );
          wait_cycles(1);
          model_rx_msg[1][link] = '0;
        end
      endcase
      if (causes[i] == "far") begin
        wait_map(1, link * 4 + EAST, "neighbor", OWN_BOUND, start, took);
        wait_cycles(20);
        expect_true(map[1].own_dead == 4'b0000, "a neighbor's link killed an own link");
        expect_true(model_sent[1][link^2] == 0 && died_count[1][link] == 0,
                    "a neighbor's link changed own state");
        continue;
      end
      check_one_death(1, link, start);
      wait_map(0, EAST * 4 + link, "neighbor", NEAR_BOUND, start, took);
      wait_map(2, WEST * 4 + link, "neighbor", NEAR_BOUND, start, took);
      wait_cycles(20);
      expect_true(model_sent[1][link^2] >= 1 && model_last[1][link^2].link_dead == (4'b1 << link),
                  $sformatf(
                  "modelled neighbor %0d got %0d messages, last %b",
                  link ^ 2,
                  model_sent[1][link^2],
                  model_last[1][link^2].link_dead
                  ));
      soft_link_dead[1][link] = 1'b0;
      wait_cycles(10);
      expect_true(map[1].own_dead[link] && (force_dead[1][link] || causes[i] == "link"),
                  "clearing FAULT_SET brought a link back");
    end
  endtask

  // The link between routers 0 and 1 dies at one side, the far side follows
  task automatic test_exchange();
    for (int round = 0; round < 4; round++) begin
      longint start;
      longint took;
      int near;
      int far;
      int near_link;
      int far_link;
      clear_fuses();
      reset();
      wait_cycles($urandom_range(200, 50));
      near = $urandom_range(1);
      far = 1 - near;
      near_link = (near == 0) ? EAST : WEST;
      far_link = near_link ^ 2;
      if (round % 2 == 0) begin
        $display("[%0d] round %0d: FAULT_SET on link %0d of router %0d", cycle, round, near_link,
                 near);
        start = cycle;
        soft_link_dead[near][near_link] = 1'b1;
        wait_map(near, near_link, "own", OWN_BOUND, start, took);
      end else begin
        $display("[%0d] round %0d: wire into router %0d cut", cycle, round, near);
        wire_cut[near][near_link] = 1'b1;
        start = cycle;
        wait_map(near, near_link, "own", FAR_BOUND, start, took);
        start = own_seen[near][near_link] - 1;
      end
      wait_map(far, far_link, "own", FAR_BOUND, start, took);
      wait_map(2, WEST * 4 + WEST, "neighbor", near == 1 ? NEAR_BOUND : FAR_BOUND, start, took);
      wait_cycles(40);
      for (int r = 0; r < 2; r++) begin
        int link = (r == 0) ? EAST : WEST;
        expect_true(died_count[r][link] == 1, $sformatf(
                    "router %0d counted %0d deaths of link %0d", r, died_count[r][link], link));
        expect_true(model_last[r][NORTH].link_dead[link] && model_last[r][SOUTH].link_dead[link],
                    $sformatf("router %0d did not tell its modelled neighbors", r));
      end
    end
  endtask

  // The middle router's local pool fails
  task automatic test_router_death();
    longint start;
    longint took;
    clear_fuses();
    reset();
    wait_cycles($urandom_range(100, 30));
    start = cycle;
    $display("[%0d] local pool of router 1 fails", cycle);
    port_failed[1][PORT_LOCAL] = 1'b1;
    wait_map(0, EAST, "router", ROUTER_BOUND, start, took);
    wait_map(2, WEST, "router", ROUTER_BOUND, start, took);
    wait_map(0, EAST, "own", ROUTER_BOUND, start, took);
    wait_map(2, WEST, "own", ROUTER_BOUND, start, took);
    for (int m = 0; m < 4; m++) wait_map(1, m, "own", NOTICE_CYCLES + 2, start, took);
    wait_cycles(10);
    expect_true(router_dead[1], "router 1 not dead");
    expect_true(force_dead[1] == 4'b1111 && map[1].own_dead == 4'b1111, $sformatf(
                "router 1 force_dead %b own_dead %b", force_dead[1], map[1].own_dead));
    expect_true(map[0].neighbor_dead[EAST] == 4'b1111 && map[2].neighbor_dead[WEST] == 4'b1111,
                "neighbors do not see every link of the dead router dead");
    expect_true(
        model_sent[1][NORTH] >= 1 && model_last[1][NORTH].router_dead
                && model_last[1][NORTH].link_dead == 4'b1111,
        "router 1 sent no death notice");
    expect_true(
        model_last[0][NORTH].link_dead == 4'b1010 && model_last[2][SOUTH].link_dead == 4'b1010,
        "neighbors did not pass on the death of their own link");

    // A message taken in cycle c is in the receiver's map at c + 3
    for (int r = 0; r < ROUTERS; r += 2) begin
      for (int m = NORTH; m <= SOUTH; m += 2) begin
        $display("[%0d] router %0d told neighbor %0d after %0d cycles", cycle, r, m,
                 model_first[r][m] - start);
        expect_true(model_first[r][m] >= 0 && model_first[r][m] + 3 - start <= ROUTER_BOUND,
                    $sformatf(
                    "router %0d told neighbor %0d %0d cycles after the cause, bound %0d",
                    r,
                    m,
                    model_first[r][m] + 3 - start,
                    ROUTER_BOUND
                    ));
      end
    end
    for (int m = 0; m < 4; m++) begin
      expect_true(died_count[1][m] == 1, $sformatf(
                  "router 1 counted %0d deaths of link %0d", died_count[1][m], m));
    end
  endtask

  // A record from a modelled neighbor floods along the chain, one hop at a time
  task automatic test_flood();
    for (int round = 0; round < 4; round++) begin
      longint start;
      longint seen[ROUTERS];
      int forwarded;
      clear_fuses();
      reset();
      wait_cycles($urandom_range(60, 20));
      start = cycle;
      $display("[%0d] round %0d: router (0, 0) reports its east link dead to router 0", cycle,
               round);
      model_rx_msg[0][NORTH] = record_msg(coord_t'{y: 4'd0, x: 4'd0}, 1'b0, 4'b0011);
      wait_cycles(1);
      model_rx_msg[0][NORTH] = '0;
      foreach (seen[r]) seen[r] = -1;
      while (cycle < start + 200 && seen[ROUTERS-1] < 0) begin
        for (int r = 0; r < ROUTERS; r++) begin
          if (far_record[r].link_dead[EAST] && seen[r] < 0) seen[r] = cycle;
        end
        @(negedge clk);
      end
      for (int r = 0; r < ROUTERS; r++) begin
        $display("[%0d] router %0d has the record after %0d cycles (bound %0d)", cycle, r,
                 seen[r] - start, OWN_BOUND + r * HOP_BOUND);
        expect_true(seen[r] >= 0 && seen[r] - start <= OWN_BOUND + r * HOP_BOUND, $sformatf(
                    "router %0d took %0d cycles for a record %0d hops away", r, seen[r] - start, r
                    ));
      end
      wait_cycles(20);

      // Every router passes the record to its modelled neighbors, router 0 to south only
      forwarded = 0;
      for (int r = 0; r < ROUTERS; r++) begin
        for (int m = NORTH; m <= SOUTH; m += 2) begin
          if (r != 0 || m != NORTH) forwarded += model_far[r][m] != 0;
        end
      end
      expect_true(forwarded == 2 * ROUTERS - 1 && model_far[0][NORTH] == 0, $sformatf(
                  "record passed to %0d modelled neighbors, %0d back to its sender", forwarded,
                  model_far[0][NORTH]));
      expect_true(map[0].own_dead[NORTH] == 1'b0,
                  "a record of a neighbor's other link killed an own link");
    end
  endtask

  initial begin
    cfg = MESH_CFG_RESET;
    cfg.heartbeat_timeout = 8'(HEARTBEAT);
    cfg.replay_timeout = 8'd16;
    rst_n = 1'b0;
    clear_fuses();
    if (!$value$plusargs("test=%s", test_name)) test_name = "causes";
    $display("test fmgr_%s", test_name);
    case (test_name)
      "boot": test_boot();
      "causes": test_causes();
      "exchange": test_exchange();
      "router_death": test_router_death();
      "flood": test_flood();
      default: $fatal(1, "FAIL fmgr_%s: unknown test", test_name);
    endcase
    wait_cycles(10);
    if (errors != 0) begin
      $fatal(1, "FAIL fmgr_%s: %0d errors", test_name, errors);
    end
    $display("PASS fmgr_%s", test_name);
    $finish;
  end

endmodule
