// Fault-state flood and reach set testbench

`ifndef TB_REACH_X
`define TB_REACH_X 4
`endif
`ifndef TB_REACH_Y
`define TB_REACH_Y 4
`endif

module tb_lnc_reach;
  import lnc_pkg::*;

  localparam int MESH_X = `TB_REACH_X;
  localparam int MESH_Y = `TB_REACH_Y;
  localparam int ROUTERS = MESH_X * MESH_Y;
  localparam int LINK_DELAY = 4;
  localparam int HEARTBEAT = 40;
  localparam int NOTICE_CYCLES = 32;
  localparam int WATCHDOG_CYCLES = 200000;

  logic clk = 1'b0;
  logic rst_n;
  longint cycle = 0;
  int errors = 0;
  string test_name;
  string run_name;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "FAIL %s: watchdog expired after %0d cycles", run_name, cycle);
    end
  end

  // Stimulus and observation of each router
  logic [ROUTERS-1:0] fuse_tile_dead;
  logic [ROUTERS-1:0][3:0] fuse_link_dead;
  logic [ROUTERS-1:0][3:0] fuse_neighbor_dead;
  logic [ROUTERS-1:0][3:0][3:0] fuse_neighbor_link_dead;
  logic [ROUTERS-1:0][NUM_PORTS-1:0] port_failed;
  logic [ROUTERS-1:0][3:0] end_dead;
  logic [ROUTERS-1:0][3:0] force_dead;
  logic [ROUTERS-1:0] router_dead;
  fault_map_t [ROUTERS-1:0] map;
  tile_set_t [ROUTERS-1:0] reach;
  fstate_t [ROUTERS-1:0][ROUTERS-1:0] records;
  circ_msg_t [ROUTERS-1:0][3:0] tx_msg;
  circ_msg_t [ROUTERS-1:0][3:0] rx_msg;
  logic [ROUTERS-1:0][3:0] tx_ready;

  // Messages on the way, one pipe per link direction
  circ_msg_t pipe[ROUTERS][4][LINK_DELAY];
  longint far_death[ROUTERS][4];
  int messages;
  int lost;

  function automatic coord_t tile_of(int r);
    return coord_t'{y: COORD_W'(r / MESH_X), x: COORD_W'(r % MESH_X)};
  endfunction

  // Neighbor router behind mesh port m, or -1 at the edge
  function automatic int neighbor_of(int r, int m);
    int x = r % MESH_X;
    int y = r / MESH_X;
    case (m)
      0: return y > 0 ? r - MESH_X : -1;
      1: return x < MESH_X - 1 ? r + 1 : -1;
      2: return y < MESH_Y - 1 ? r + MESH_X : -1;
      default: return x > 0 ? r - 1 : -1;
    endcase
  endfunction

  for (genvar r = 0; r < ROUTERS; r++) begin : g_router
    lnc_circ_if rx_if[NUM_MESH_PORTS] ();
    lnc_circ_if tx_if[NUM_MESH_PORTS] ();
    lnc_fault_if faults ();

    for (genvar m = 0; m < NUM_MESH_PORTS; m++) begin : g_port
      assign tx_msg[r][m] = tx_if[m].msg;
      assign tx_if[m].ready = tx_ready[r][m];
      assign rx_if[m].msg = rx_msg[r][m];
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
        .soft_link_dead         (4'b0000),
        .link_dead              (end_dead[r]),
        .port_failed            (port_failed[r]),
        .force_dead             (force_dead[r]),
        .rx_fstate              (rx_if),
        .tx_fstate              (tx_if),
        .faults                 (faults),
        .router_dead            (router_dead[r]),
        .link_died              ()
    );

    assign map[r]   = faults.map;
    assign reach[r] = faults.reach;
    assign records[r] = u_fmgr.records;
  end

  function automatic void fail(string text);
    errors++;
    $error("[%0d] %s", cycle, text);
  endfunction

  // Deliver a message at the far end unless either end of its link is dead
  always_comb begin
    for (int r = 0; r < ROUTERS; r++) begin
      for (int m = 0; m < 4; m++) begin
        int n;
        rx_msg[r][m] = '0;
        n = neighbor_of(r, m);
        if (n >= 0 && !end_dead[r][m] && !end_dead[n][m^2]) begin
          rx_msg[r][m] = pipe[n][m^2][LINK_DELAY-1];
        end
      end
    end
  end

  // Move the pipes, count messages and losses
  always @(posedge clk) begin
    for (int r = 0; r < ROUTERS; r++) begin
      for (int m = 0; m < 4; m++) begin
        int n;
        n = neighbor_of(r, m);
        if (n >= 0 && pipe[r][m][LINK_DELAY-1].op != CIRC_NONE
            && (end_dead[r][m] || end_dead[n][m^2])) begin
          lost++;
        end
        for (int d = LINK_DELAY - 1; d > 0; d--) pipe[r][m][d] <= pipe[r][m][d-1];
        pipe[r][m][0] <= '0;
        if (rst_n && tx_msg[r][m].op != CIRC_NONE && tx_ready[r][m]) begin
          pipe[r][m][0] <= tx_msg[r][m];
          messages++;
        end
        if (!rst_n) begin
          for (int d = 0; d < LINK_DELAY; d++) pipe[r][m][d] <= '0;
        end
      end
    end
  end

  // Random ready toward every link
  always @(negedge clk) begin
    for (int r = 0; r < ROUTERS; r++) begin
      for (int m = 0; m < 4; m++) tx_ready[r][m] = $urandom_range(3) != 0;
    end
  end

  // Kill a forced link at its own side, and the far side by heartbeat loss
  always @(negedge clk) begin
    if (rst_n) begin
      for (int r = 0; r < ROUTERS; r++) begin
        for (int m = 0; m < 4; m++) begin
          int n;
          n = neighbor_of(r, m);
          if (force_dead[r][m]) end_dead[r][m] = 1'b1;
          if (far_death[r][m] >= 0 && cycle >= far_death[r][m]) begin
            end_dead[r][m] = 1'b1;
            far_death[r][m] = -1;
          end
          if (end_dead[r][m] && n >= 0 && !end_dead[n][m^2] && far_death[n][m^2] < 0) begin
            far_death[n][m^2] = cycle + $urandom_range(HEARTBEAT, 1);
          end
        end
      end
    end
  end

  // Reference: every router dead or reported dead, every link dead at either end
  function automatic bit link_live(int r, int m);
    int n;
    n = neighbor_of(r, m);
    if (n < 0) return 0;
    if (router_dead[r] || router_dead[n] || port_failed[r][PORT_LOCAL] || port_failed[n][PORT_LOCAL])
      return 0;
    return !end_dead[r][m] && !end_dead[n][m^2] && !map[r].own_dead[m] && !map[n].own_dead[m^2];
  endfunction

  function automatic tile_set_t model_reach(int r);
    bit seen[ROUTERS];
    int queue[$];
    tile_set_t set;
    set = '0;
    foreach (seen[i]) seen[i] = 0;
    seen[r] = 1;
    queue.push_back(r);
    while (queue.size() > 0) begin
      int here;
      here = queue.pop_front();
      set[{tile_of(here).y, tile_of(here).x}] = 1'b1;
      for (int m = 0; m < 4; m++) begin
        int n;
        n = neighbor_of(here, m);
        if (n >= 0 && !seen[n] && link_live(here, m)) begin
          seen[n] = 1;
          queue.push_back(n);
        end
      end
    end
    return set;
  endfunction

  function automatic bit router_live(int r);
    return !router_dead[r] && !port_failed[r][PORT_LOCAL];
  endfunction

  // Check every cycle that no live router leaves out a tile it can reach
  always @(negedge clk) begin
    if (rst_n && cycle > 0) begin
      for (int r = 0; r < ROUTERS; r++) begin
        if (router_live(r)) begin
          tile_set_t truth;
          truth = model_reach(r);
          if ((truth & ~reach[r]) != '0) begin
            fail($sformatf("router %0d reach set %h leaves out reachable tiles of %h", r,
                           reach[r], truth));
          end
        end
      end
    end
  end

  // Whether every live router's reach set is exact and its copies of the
  // records of every router it reaches are complete
  function automatic bit all_exact();
    for (int r = 0; r < ROUTERS; r++) begin
      if (router_live(r)) begin
        tile_set_t truth;
        truth = model_reach(r);
        if (reach[r] != truth) return 0;
        for (int s = 0; s < ROUTERS; s++) begin
          if (truth[{tile_of(s).y, tile_of(s).x}] && records[r][s] != records[s][s]) return 0;
        end
      end
    end
    return 1;
  endfunction

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  // Wait until every reach set is exact and check the time against the bound
  task automatic wait_exact(string what, longint start, int bound);
    longint limit;
    limit = start + bound + 2000;
    while (!all_exact() && cycle < limit) @(negedge clk);
    if (!all_exact()) begin
      for (int r = 0; r < ROUTERS; r++) begin
        if (router_live(r) && reach[r] != model_reach(r)) begin
          fail($sformatf("%s: router %0d reach set %h, expected %h", what, r, reach[r],
                         model_reach(r)));
        end else if (router_live(r)) begin
          fail($sformatf("%s: router %0d has not learned every record it reaches", what, r));
        end
      end
    end else begin
      $display("[%0d] %s: every reach set exact after %0d cycles (bound %0d)", cycle, what,
               cycle - start, bound);
      if (cycle - start > bound) begin
        fail($sformatf("%s: reach sets took %0d cycles, bound %0d", what, cycle - start, bound));
      end
    end
  endtask

  // Fuses consistent across every link, as the mesh wiring gives them
  task automatic set_fuses(int tile_deaths, int link_deaths);
    fuse_tile_dead = '0;
    fuse_link_dead = '0;
    for (int i = 0; i < tile_deaths; i++) fuse_tile_dead[$urandom_range(ROUTERS - 1)] = 1'b1;
    for (int i = 0; i < link_deaths; i++) begin
      int r;
      int m;
      int n;
      r = $urandom_range(ROUTERS - 1);
      m = $urandom_range(3);
      n = neighbor_of(r, m);
      if (n >= 0) begin
        fuse_link_dead[r][m] = 1'b1;
        fuse_link_dead[n][m^2] = 1'b1;
      end
    end
    for (int r = 0; r < ROUTERS; r++) begin
      for (int m = 0; m < 4; m++) begin
        int n;
        n = neighbor_of(r, m);
        if (n < 0) begin
          fuse_link_dead[r][m] = 1'b1;
        end else if (fuse_tile_dead[n]) begin
          fuse_link_dead[r][m] = 1'b1;
        end
      end
    end
    for (int r = 0; r < ROUTERS; r++) begin
      for (int m = 0; m < 4; m++) begin
        int n;
        n = neighbor_of(r, m);
        if (n < 0) begin
          fuse_neighbor_dead[r][m] = 1'b1;
          fuse_neighbor_link_dead[r][m] = '1;
        end else begin
          fuse_neighbor_dead[r][m] = fuse_tile_dead[n];
          fuse_neighbor_link_dead[r][m] = fuse_link_dead[n] | {4{fuse_tile_dead[n]}};
        end
      end
    end
  endtask

  task automatic reset();
    rst_n = 1'b0;
    port_failed = '0;
    for (int r = 0; r < ROUTERS; r++) begin
      end_dead[r] = fuse_link_dead[r] | {4{fuse_tile_dead[r]}};
      for (int m = 0; m < 4; m++) far_death[r][m] = -1;
    end
    wait_cycles(4);
    rst_n = 1'b1;
    messages = 0;
    lost = 0;
    $display("[%0d] reset released, %0d tiles and %0d link ends fused", cycle, $countones(
             fuse_tile_dead), $countones(fuse_link_dead));
  endtask

  // Propagation bound of a set of deaths
  // The far side learns by heartbeat, a dying router kills its links after the
  // notice, and each hop of the flood takes the link delay, the receive and
  // send registers and one message per changed record ahead of it, at a ready
  // of three cycles in four.
  function automatic int settle_bound(int changed_records);
    int hop;
    hop = LINK_DELAY + 3 + 2 * changed_records;
    return HEARTBEAT + NOTICE_CYCLES + 2 + (ROUTERS - 1) * hop + ROUTERS + 2;
  endfunction

  // Kill one end of a link at random
  task automatic kill_link(int r, int m);
    if (neighbor_of(r, m) >= 0 && !end_dead[r][m]) begin
      $display("[%0d] link %0d of router %0d dies at this end", cycle, m, r);
      end_dead[r][m] = 1'b1;
    end
  endtask

  // Random tiles outside a group, for the group's boundary
  function automatic bit in_group(int r, int group[$]);
    foreach (group[i]) if (group[i] == r) return 1;
    return 0;
  endfunction

  // Fuses at reset, reach sets from the flood of every fused record
  task automatic test_fuses();
    for (int round = 0; round < 6; round++) begin
      longint start;
      set_fuses(round % 3, 2 + round);
      reset();
      start = cycle;
      wait_exact($sformatf("fuses round %0d", round), start, settle_bound(ROUTERS));
      wait_cycles(50);
      $display("[%0d] round %0d: %0d messages", cycle, round, messages);
    end
  endtask

  // A group of live tiles cut off together, its boundary links dying one by one
  task automatic test_group_cut();
    for (int round = 0; round < 6; round++) begin
      int group[$];
      int first;
      int grow;
      longint start;
      int deaths;
      set_fuses(0, 0);
      reset();
      wait_cycles(80);

      // Grow a connected group of two to four tiles
      first = $urandom_range(ROUTERS - 1);
      group.push_back(first);
      grow = $urandom_range(4, 2);
      while (group.size() < grow) begin
        int from;
        int n;
        from = group[$urandom_range(group.size() - 1)];
        n = neighbor_of(from, $urandom_range(3));
        if (n >= 0 && !in_group(n, group)) group.push_back(n);
      end
      $display("[%0d] round %0d: group of %0d tiles from router %0d", cycle, round, group.size(),
               first);

      // Kill its boundary, near end or far end, a few cycles apart
      start = cycle;
      deaths = 0;
      foreach (group[i]) begin
        for (int m = 0; m < 4; m++) begin
          int n;
          n = neighbor_of(group[i], m);
          if (n >= 0 && !in_group(n, group)) begin
            if ($urandom_range(1)) kill_link(group[i], m);
            else kill_link(n, m ^ 2);
            deaths += 2;
            wait_cycles($urandom_range(12));
          end
        end
      end
      wait_exact($sformatf("group round %0d", round), start, settle_bound(deaths));
      foreach (group[i]) begin
        for (int r = 0; r < ROUTERS; r++) begin
          coord_t t;
          t = tile_of(group[i]);
          if (!in_group(r, group) && router_live(r) && reach[r][{t.y, t.x}]) begin
            fail($sformatf("router %0d still reaches router %0d of the cut-off group", r,
                           group[i]));
          end
        end
      end
      $display("[%0d] round %0d: %0d messages, %0d lost on dead links", cycle, round, messages,
               lost);
    end
  endtask

  // A neighbor whose own link to the tile died first learns the later deaths
  task automatic test_stale_neighbor();
    for (int round = 0; round < 6; round++) begin
      int tile;
      int first_port;
      int near;
      longint start;
      set_fuses(0, round % 2);
      reset();
      wait_cycles(60);
      do begin
        tile = $urandom_range(ROUTERS - 1);
        first_port = $urandom_range(3);
        near = neighbor_of(tile, first_port);
      end while (near < 0 || fuse_tile_dead[tile] || fuse_tile_dead[near]);
      $display("[%0d] round %0d: router %0d loses its link to router %0d first", cycle, round,
               near, tile);
      start = cycle;
      kill_link(near, first_port ^ 2);
      wait_cycles($urandom_range(HEARTBEAT + 60, 1));
      for (int m = 0; m < 4; m++) begin
        if (m != first_port) begin
          kill_link(tile, m);
          wait_cycles($urandom_range(6));
        end
      end
      wait_exact($sformatf("stale round %0d", round), start, settle_bound(8) + HEARTBEAT + 60);
      if (router_live(near) && reach[near][{tile_of(tile).y, tile_of(tile).x}]) begin
        fail($sformatf("router %0d still reaches its cut-off neighbor %0d", near, tile));
      end
    end
  endtask

  // Deaths at far corners in the same cycle, floods crossing in flight
  task automatic test_crossing();
    for (int round = 0; round < 4; round++) begin
      longint start;
      set_fuses(0, 0);
      reset();
      wait_cycles(50);
      start = cycle;
      kill_link(0, 1 + (round % 2));
      kill_link(ROUTERS - 1, 3 - (round % 2) * 3);
      wait_cycles(round);
      kill_link(0, 2 - (round % 2));
      kill_link(ROUTERS - 1, (round % 2) * 3);
      kill_link(MESH_X - 1, 2);
      kill_link(ROUTERS - MESH_X, 0);
      wait_exact($sformatf("crossing round %0d", round), start, settle_bound(8));
    end
  endtask

  // Random link and router deaths, some messages lost on links that die
  task automatic test_random();
    for (int round = 0; round < 8; round++) begin
      longint start;
      int count;
      set_fuses(round % 2, round % 3);
      reset();
      wait_cycles($urandom_range(80, 10));
      start = cycle;
      count = $urandom_range(2 * ROUTERS / 3, 2);
      for (int i = 0; i < count; i++) begin
        int r;
        r = $urandom_range(ROUTERS - 1);
        if ($urandom_range(9) == 0 && router_live(r)) begin
          $display("[%0d] local pool of router %0d fails", cycle, r);
          port_failed[r][PORT_LOCAL] = 1'b1;
        end else begin
          kill_link(r, $urandom_range(3));
        end
        wait_cycles($urandom_range(3));
      end
      wait_exact($sformatf("random round %0d", round), start, settle_bound(2 * count + 4));
      $display("[%0d] round %0d: %0d deaths, %0d messages, %0d lost on dead links", cycle, round,
               count, messages, lost);
    end
  endtask

  // A reset in the middle of a flood leaves nothing of it behind
  task automatic test_reset();
    for (int round = 0; round < 6; round++) begin
      longint start;
      set_fuses(0, 1);
      reset();
      wait_cycles(40);
      for (int i = 0; i < 4; i++) kill_link($urandom_range(ROUTERS - 1), $urandom_range(3));
      wait_cycles($urandom_range(LINK_DELAY + 6));
      $display("[%0d] round %0d: reset during the flood", cycle, round);
      set_fuses(round % 2, round % 3);
      reset();
      start = cycle;
      wait_exact($sformatf("reset round %0d", round), start, settle_bound(ROUTERS));
      for (int r = 0; r < ROUTERS; r++) begin
        if (router_live(r) && map[r].own_dead != (fuse_link_dead[r] | {4{fuse_tile_dead[r]}})) begin
          fail($sformatf("router %0d own_dead %b after reset, fuses give %b", r, map[r].own_dead,
                         fuse_link_dead[r]));
        end
      end
    end
  endtask

  initial begin
    rst_n = 1'b0;
    port_failed = '0;
    end_dead = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("name=%s", run_name)) run_name = {"reach_", test_name};
    $display("test %s on %0d x %0d", run_name, MESH_X, MESH_Y);
    case (test_name)
      "fuses": test_fuses();
      "group_cut": test_group_cut();
      "stale_neighbor": test_stale_neighbor();
      "crossing": test_crossing();
      "random": test_random();
      "reset": test_reset();
      default: $fatal(1, "FAIL %s: unknown test", run_name);
    endcase
    wait_cycles(10);
    if (errors != 0) begin
      $fatal(1, "FAIL %s: %0d errors", run_name, errors);
    end
    $display("PASS %s", run_name);
    $finish;
  end

endmodule
