// Tests of resets under partly moved packets and queued requests

  // Request raised on one m_axi port and not yet answered there
  class issue_entry;
    bit       write;
    bit [5:0] id;
    addr_t    addr;
    longint   raised;
    int       resets;
  endclass

  // Issue order on one target port across mesh resets
  // A request counts from the first cycle of its AWVALID or ARVALID to its B
  // handshake or last R handshake. The slave answers the oldest request of an
  // ID first, so a B or RLAST retires the oldest open entry with that ID.
  class issue_watch;
    int         tile;
    tile_vif_t  vif;
    int         resets;
    bit         mesh_low;
    bit         aw_held;
    bit         ar_held;
    issue_entry open[$];
    issue_entry raised[$];
    string      violations[$];
    longint     violation_cycles[$];

    function new(int tile, tile_vif_t vif);
      this.tile = tile;
      this.vif = vif;
    endfunction

    task automatic run();
      forever begin
        @(posedge vif.clk);
        sample();
      end
    endtask

    function string describe(issue_entry entry);
      return $sformatf("%s id %0d addr %h raised at cycle %0d", entry.write ? "write" : "read", entry.id, entry.addr,
                       entry.raised);
    endfunction

    // Record a new request and check that nothing from before the last mesh reset is still open
    function void raise(bit write, bit [5:0] id, addr_t addr);
      issue_entry entry = new();
      entry.write = write;
      entry.id = id;
      entry.addr = addr;
      entry.raised = tb_clock::mesh_cycle;
      entry.resets = resets;
      foreach (open[i]) begin
        if (open[i].resets < resets) begin
          violations.push_back($sformatf("%s on tile %0d's m_axi while the %s, issued before the mesh reset, is still open",
                                         describe(entry), tile, describe(open[i])));
          violation_cycles.push_back(entry.raised);
          break;
        end
      end
      open.push_back(entry);
      raised.push_back(entry);
    endfunction

    function void retire(bit write, bit [5:0] id);
      foreach (open[i]) begin
        if (open[i].write == write && open[i].id == id) begin
          open.delete(i);
          return;
        end
      end
    endfunction

    function void sample();
      if (!vif.rst_n) begin
        open.delete();
        aw_held = 0;
        ar_held = 0;
        return;
      end
      if (!vif.rst_mesh_n && !mesh_low) resets++;
      mesh_low = !vif.rst_mesh_n;
      if (vif.m_awvalid && !aw_held) raise(1, vif.m_awid, vif.m_awaddr);
      if (vif.m_arvalid && !ar_held) raise(0, vif.m_arid, vif.m_araddr);
      aw_held = vif.m_awvalid && !vif.m_awready;
      ar_held = vif.m_arvalid && !vif.m_arready;
      if (vif.m_bvalid && vif.m_bready) retire(1, vif.m_bid);
      if (vif.m_rvalid && vif.m_rready && vif.m_rlast) retire(0, vif.m_rid);
    endfunction

    function bit is_open(addr_t addr);
      foreach (open[i]) if (open[i].addr == addr) return 1;
      return 0;
    endfunction
  endclass

  // Tests of tile and mesh resets that cut packets and queued requests
  class top_reset_tests;
    // Mesh cycles after rst_mesh_n falls in which a response may still be
    // raised, the 4 tile cycles that tb_top_tile_if allows the synchronizers
    localparam int unsigned MARGIN_MESH_CYCLES = 6;
    localparam bit [31:0] CASE_A_ROUTE_CFG = 32'h0000_2608;

    top_env      env;
    string       name;
    int unsigned seed;
    bit          load_on;
    int          load_running;
    bit          paused[NT];
    longint      reset_asserted;
    longint      reset_released;
    longint      age_limit;
    issue_watch  watches[NT];

    function new(top_env env);
      this.env = env;
      this.name = env.name;
      seed = $get_initial_random_seed();
    endfunction

    // One failed check as a case line: test, seed, cycle, expected and seen
    function void report_case(longint cycle, string what, string expected, string seen);
      env.fail($sformatf("CASE test top_%s seed %0d cycle %0d: %s; expected %s; seen %s", name, seed, cycle, what,
                         expected, seen));
    endfunction

    // Stop the run after a case that leaves nothing more to check
    function void stop(string why);
      env.dump_outstanding();
      $fatal(1, "FAIL top_%s: seed %0d cycle %0d: %s", name, seed, tb_clock::mesh_cycle, why);
    endfunction

    // Longest time a transaction may stay open: NI_TIMEOUT after its tag is
    // taken, and up to two drain bounds of hold before that, plus one drain
    // bound for the hold of the errored tag
    function longint response_limit();
      return longint'(env.scoreboard.ni_timeout) + 3 * env.drain_bound() + 64 + 500;
    endfunction

    function void start_checks();
      env.note($sformatf("seed %0d", seed));
      age_limit = response_limit();
      env.stall_limit = age_limit + 1000;
      fork
        age_watch();
      join_none
    endfunction

    // Fail any transaction left open past the response limit, even while others still move
    task automatic age_watch();
      forever begin
        env.wait_mesh(256);
        foreach (env.scoreboard.by_key[key]) begin
          axi_txn txn = env.scoreboard.by_key[key];
          if (txn.done || txn.abandoned || tb_clock::mesh_cycle - txn.accept_cycle <= age_limit) continue;
          report_case(tb_clock::mesh_cycle, $sformatf("%s accepted at cycle %0d", txn.describe(), txn.accept_cycle),
                      $sformatf("a response within %0d mesh cycles", age_limit),
                      $sformatf("still open, %0d of %0d W beats taken, landed %0d times", txn.w_beats_sent,
                                txn.write ? txn.beats() : 0, txn.land_count));
          stop("a transaction hangs");
        end
      end
    endtask

    // Wait until every transaction of a group has ended, or report the hang
    task automatic wait_group(axi_txn group[$], string what, longint limit = -1);
      longint start = tb_clock::mesh_cycle;
      bit open = 1;
      if (limit < 0) limit = response_limit();
      while (open && tb_clock::mesh_cycle - start <= limit) begin
        env.wait_mesh(8);
        open = 0;
        foreach (group[i]) if (!group[i].done && !group[i].abandoned) open = 1;
      end
      if (!open) return;
      foreach (group[i]) begin
        axi_txn txn = group[i];
        tile_vif_t vif = env.vifs[txn.source];
        string port = "";
        if (txn.done || txn.abandoned) continue;
        if (env.masters[txn.source].w_current == txn && vif.s_wvalid && !vif.s_wready)
          port = $sformatf(", its W beat %0d waiting with WVALID high and WREADY low", txn.w_beats_sent);
        report_case(tb_clock::mesh_cycle, $sformatf("%s: %s", what, txn.describe()),
                    $sformatf("a response within %0d mesh cycles", limit),
                    $sformatf("%s, %0d of %0d W beats taken, landed %0d times%s",
                              txn.accepted ? $sformatf("accepted at cycle %0d and still open", txn.accept_cycle) :
                                  "never accepted", txn.w_beats_sent, txn.write ? txn.beats() : 0, txn.land_count,
                              port));
      end
      stop($sformatf("%s did not end", what));
    endtask

    // Pulse rst_mesh_n and record when it fell and rose
    task automatic pulse_mesh_reset(int cycles);
      fork
        begin
          while (env.mesh.rst_n) @(posedge env.mesh.clk);
          reset_asserted = tb_clock::mesh_cycle;
          while (!env.mesh.rst_n) @(posedge env.mesh.clk);
          reset_released = tb_clock::mesh_cycle;
        end
      join_none
      env.mesh_reset(cycles);
      env.wait_mesh(1);
    endtask

    // Write the short probe budgets again, which the mesh reset has cleared
    task automatic restore_route();
      env.wait_mesh(50);
      env.short_drain();
      env.probe_ttl = 32;
      env.backoff_limit = 16;
    endtask

    task automatic use_short_drain();
      env.short_drain();
      env.probe_ttl = 32;
      env.backoff_limit = 16;
    endtask

    // Transactions open at the mesh reset complete with SLVERR
    // A response raised in the first tile cycles after rst_mesh_n falls, before
    // the tile side can see the reset, may still complete its transaction.
    // A read burst whose first beat came before that is not cut either.
    function void check_reset_outcome(axi_txn txn, string what);
      longint answered = txn.write ? txn.response_cycle : txn.first_beat_cycle;
      if (!txn.accepted || txn.accept_cycle > reset_released || !txn.done) return;
      if (answered <= reset_asserted + MARGIN_MESH_CYCLES) return;
      foreach (txn.got_resp[k]) begin
        if (txn.got_resp[k] != SLVERR) begin
          report_case(txn.response_cycle, $sformatf("%s: %s accepted at cycle %0d, mesh reset from cycle %0d to %0d",
                                                   what, txn.describe(), txn.accept_cycle, reset_asserted,
                                                   reset_released),
                      "SLVERR once the mesh side is back",
                      $sformatf("%s on beat %0d%s", resp_name(txn.got_resp[k]), k,
                                txn.land_count == 0 ? "" : $sformatf(", issued at its target at cycle %0d", txn.land_cycle)));
          return;
        end
      end
      if (txn.write && txn.w_beats_sent != txn.beats()) begin
        report_case(txn.response_cycle, $sformatf("%s: %s", what, txn.describe()), "every W beat taken before the B",
                    $sformatf("%0d of %0d", txn.w_beats_sent, txn.beats()));
      end
    endfunction

    // Requests taken at s_axi before the mesh reset ended are never issued after it
    function void check_not_issued_after(axi_txn txn, string what);
      if (!txn.accepted || txn.accept_cycle > reset_released || txn.land_count == 0) return;
      if (txn.land_cycle < reset_released) return;
      report_case(txn.land_cycle, $sformatf("%s: %s accepted at cycle %0d, mesh reset from cycle %0d to %0d", what,
                                           txn.describe(), txn.accept_cycle, reset_asserted, reset_released),
                  "never issued at its target after the reset",
                  $sformatf("issued on tile %0d's m_axi at cycle %0d and answered %s", txn.target, txn.land_cycle,
                            txn.got_resp.size() == 0 ? "nothing" : resp_name(txn.got_resp[0])));
    endfunction

    // Record the requests raised on the m_axi port of every tile
    function void watch_targets();
      foreach (watches[t]) begin
        watches[t] = new(t, env.vifs[t]);
        fork
          automatic issue_watch watch = watches[t];
          watch.run();
        join_none
      end
    endfunction

    // A request taken before a mesh reset is raised on no tile's m_axi from that reset on
    // check_not_issued_after sees only writes whose beats all reached a slave and were
    // matched, so this looks at the raised AWVALID and ARVALID of every tile instead.
    function void check_not_raised(axi_txn txn, longint since, string what);
      foreach (watches[t]) begin
        foreach (watches[t].raised[i]) begin
          issue_entry entry = watches[t].raised[i];
          if (entry.write != txn.write || entry.addr != txn.addr || entry.raised < since) continue;
          report_case(entry.raised, $sformatf("%s: %s accepted at cycle %0d, first mesh reset at cycle %0d", what,
                                             txn.describe(), txn.accept_cycle, since),
                      "never issued at a target after the reset",
                      $sformatf("%s on tile %0d's m_axi, %0d mesh cycles after the first reset, answered %s at s_axi",
                                watches[t].describe(entry), t, entry.raised - since,
                                txn.got_resp.size() == 0 ? "nothing" : resp_name(txn.got_resp[0])));
          return;
        end
      end
    endfunction

    // A later transaction runs as if no reset had come
    function void check_normal(axi_txn txn, string what);
      if (txn.land_count != 1) begin
        report_case(txn.response_cycle, $sformatf("%s: %s", what, txn.describe()), "issued once at its target",
                    $sformatf("issued %0d times, answered %s", txn.land_count,
                              txn.got_resp.size() == 0 ? "nothing" : resp_name(txn.got_resp[0])));
      end
    endfunction

    // Requests from one tile to one target at a fixed chance per tile cycle
    task automatic steady_load(int source, int target, int unsigned percent, int window);
      load_running++;
      while (load_on) begin
        @(posedge env.vifs[source].clk);
        if (paused[source] || !chance(percent) || env.scoreboard.in_flight[source] >= window) continue;
        begin
          int to = target >= 0 ? target : $urandom_range(0, NT - 1);
          bit write = chance(50);
          env.send(env.make_quick(source, to, write || chance(50) ? AREA_DATA : AREA_PATTERN, write, 8));
        end
      end
      load_running--;
    endtask

    task automatic stop_load();
      load_on = 0;
      while (load_running != 0) env.wait_mesh(4);
    endtask

    function bit initiator_idle(int tile);
      return env.masters[tile].waiting() == 0 && env.scoreboard.open_count[tile] == 0;
    endfunction

    // Tile reset while a long write is partly injected toward a busy target
    task automatic tile_reset_inject();
      int rounds = 10;
      int target = $urandom_range(0, NT - 1);
      env.reset_all();
      env.write_all(REG_ROUTE_CFG, CASE_A_ROUTE_CFG, "ROUTE_CFG");
      env.probe_ttl = 8;
      env.backoff_limit = 0;
      start_checks();
      foreach (env.slaves[t]) begin
        env.slaves[t].latency_min = 100;
        env.slaves[t].latency_max = 200;
      end
      env.note($sformatf("ROUTE_CFG %h, slaves answer after 100 to 200 tile cycles, drain bound %0d", CASE_A_ROUTE_CFG,
                         env.drain_bound()));

      // Keep the target's request VCs busy from the other tiles
      load_on = 1;
      for (int t = 0; t < NT; t++) begin
        if (t == target) continue;
        fork
          automatic int tile = t;
          steady_load(tile, target, 20, 48);
        join_none
      end
      env.note($sformatf("every other tile sends to tile %0d at 0.2 requests per tile cycle", target));
      env.wait_tile(target, 200);

      for (int round = 0; round < rounds; round++) begin
        int source = chance(50) ? target : (target + $urandom_range(1, NT - 1)) % NT;
        int hold = chance(50) ? $urandom_range(1, 8) : $urandom_range(1, 60);
        axi_txn long_write;
        axi_txn after[$];
        bit ready = 0;
        longint start;

        // Queue three requests, the long write and four writes
        paused[source] = 1;
        repeat (3) env.send(env.make_quick(source, target, AREA_DATA, chance(50), 4));
        long_write = env.make(source, target, AREA_DATA, 1);
        void'(env.fixed_shape(long_write, 15, 3, BURST_INCR));
        long_write.addr[11:0] = '0;
        long_write.fill_data();
        env.masters[source].w_gap_percent = 80;
        env.send(long_write);
        repeat (4) env.send(env.make_quick(source, target, AREA_DATA, 1, 4));
        env.note($sformatf("round %0d: tile %0d queues a 16-beat write to tile %0d behind 3 requests", round, source,
                           target));

        // Reset the source once 3 beats are in and the target's slave holds a request
        start = tb_clock::mesh_cycle;
        while (!ready && tb_clock::mesh_cycle - start <= response_limit()) begin
          env.wait_tile(source, 1);
          ready = long_write.accepted && long_write.w_beats_sent >= 3 && long_write.w_beats_sent < 16 &&
              env.slaves[target].busy() != 0;
        end
        if (!ready) begin
          report_case(tb_clock::mesh_cycle, $sformatf("round %0d setup", round),
                      "3 to 15 W beats of the long write taken while the target's slave holds a request",
                      $sformatf("%0d W beats taken, slave busy %0d", long_write.w_beats_sent,
                                env.slaves[target].busy()));
          stop("the reset point was not reached");
        end
        repeat (15) after.push_back(env.make_quick(source, target, AREA_DATA, chance(50), 4));
        env.masters[source].w_gap_percent = 20;
        env.note($sformatf("round %0d: tile %0d reset for %0d tile cycles after %0d of 16 beats, 15 requests queued at the release",
                           round, source, hold, long_write.w_beats_sent));
        env.tile_reset(source, hold, after);

        // Let the destination hold end and the requests after the reset complete
        env.wait_mesh(2 * env.drain_bound() + 500);
        wait_group(after, $sformatf("round %0d requests after the reset", round));
        paused[source] = 0;
        env.note($sformatf("round %0d: %s", round, env.scoreboard.summary()));
      end

      stop_load();
      env.wait_quiet();
    endtask

    // Forty short tile resets of idle initiators under all-to-all load
    task automatic tile_reset_idle();
      int resets = 40;
      env.reset_all();
      start_checks();
      load_on = 1;
      for (int t = 0; t < NT; t++) begin
        fork
          automatic int tile = t;
          steady_load(tile, -1, 40, 16);
        join_none
      end
      env.note("all tiles send reads and writes to all tiles at 0.4 per tile cycle");

      for (int i = 0; i < resets; i++) begin
        int victim = -1;
        int hold = $urandom_range(1, 12);
        int first_tile = $urandom_range(0, NT - 1);
        longint start;
        env.wait_mesh($urandom_range(30, 300));

        // Take a tile with nothing open, or stop one and let it empty
        for (int t = 0; t < NT; t++) begin
          int tile = (first_tile + t) % NT;
          paused[tile] = 1;
          if (initiator_idle(tile)) begin
            victim = tile;
            break;
          end
          paused[tile] = 0;
        end
        if (victim < 0) begin
          victim = $urandom_range(0, NT - 1);
          paused[victim] = 1;
          start = tb_clock::mesh_cycle;
          while (!initiator_idle(victim) && tb_clock::mesh_cycle - start <= response_limit()) env.wait_mesh(1);
          if (!initiator_idle(victim)) begin
            report_case(tb_clock::mesh_cycle, $sformatf("reset %0d: tile %0d's initiator with its load stopped", i,
                                                        victim),
                        $sformatf("nothing open within %0d mesh cycles", response_limit()),
                        $sformatf("%0d open, %0d waiting", env.scoreboard.open_count[victim],
                                  env.masters[victim].waiting()));
            stop("an initiator never emptied");
          end
        end

        // Prefer a moment in which the tile's slave is partway through a read burst
        start = tb_clock::mesh_cycle;
        while (tb_clock::mesh_cycle - start < 200 &&
               !(env.slaves[victim].r_current != null && env.slaves[victim].r_current.beat != 0))
          env.wait_tile(victim, 1);
        env.note($sformatf("reset %0d of %0d: tile %0d for %0d tile cycles, %0d transactions outstanding", i + 1,
                           resets, victim, hold, env.scoreboard.outstanding()));
        env.tile_reset(victim, hold);
        paused[victim] = 0;
      end

      stop_load();
      env.wait_quiet();
    endtask

    // Mesh resets while write beats are pending at one initiator port
    task automatic mesh_reset_w_pending();
      int source = NT - 1;
      int rounds = 40;
      env.reset_all();
      use_short_drain();
      start_checks();
      env.masters[source].w_gap_percent = 67;

      for (int round = 0; round < rounds; round++) begin
        bit beats_done = round % 3 == 2;
        int count = $urandom_range(1, 3);
        int hold = $urandom_range(3, 12);
        axi_txn group[$];
        axi_txn later[$];
        axi_txn last;
        bit ready = 0;
        longint start;

        // Queue the writes and one more
        env.masters[source].w_may_lead = chance(50);
        repeat (count) group.push_back(env.make_quick(source, $urandom_range(0, NT - 1), AREA_DATA, 1, 8));
        last = env.make_quick(source, $urandom_range(0, NT - 1), AREA_DATA, 1, 8);
        group.push_back(last);
        foreach (group[i]) env.send(group[i]);

        // Reset a few cycles after the last AW, or once no W beat is left at the port
        start = tb_clock::mesh_cycle;
        while (!ready && tb_clock::mesh_cycle - start <= response_limit()) begin
          env.wait_tile(source, 1);
          if (beats_done) begin
            ready = 1;
            foreach (group[i]) if (!group[i].accepted || group[i].w_beats_sent != group[i].beats()) ready = 0;
          end else begin
            ready = last.accepted;
          end
        end
        if (!ready) begin
          report_case(tb_clock::mesh_cycle, $sformatf("round %0d setup", round),
                      beats_done ? "every W beat of the writes taken" : "the AW of the last write taken",
                      $sformatf("last write %0d of %0d W beats, accepted %0d", last.w_beats_sent, last.beats(),
                                last.accepted));
          stop("the reset point was not reached");
        end
        if (!beats_done) env.wait_tile(source, $urandom_range(0, 6));
        begin
          int pending = 0;
          foreach (group[i]) if (group[i].accepted && group[i].w_beats_sent != group[i].beats()) pending++;
          env.note($sformatf("round %0d: %0d writes from tile %0d, mesh reset for %0d cycles with %0d of them owing W beats",
                             round, group.size(), source, hold, pending));
        end
        pulse_mesh_reset(hold);
        restore_route();

        // Let the writes end, then run more
        wait_group(group, $sformatf("round %0d writes across the mesh reset", round));
        foreach (group[i]) check_reset_outcome(group[i], $sformatf("round %0d", round));
        repeat ($urandom_range(1, 3)) later.push_back(env.make_quick(source, $urandom_range(0, NT - 1), AREA_DATA, 1, 8));
        foreach (later[i]) env.send(later[i]);
        wait_group(later, $sformatf("round %0d writes after the mesh reset", round));
        foreach (later[i]) check_normal(later[i], $sformatf("round %0d write after the mesh reset", round));
        env.note($sformatf("round %0d: %s", round, env.scoreboard.summary()));
      end
      env.wait_quiet();
    endtask

    // Same-AWID writes to one address across a mesh reset, the slave holding the first
    task automatic mesh_reset_held();
      int source = 0;
      int target = 1 % NT;
      int rounds = 4;
      int reported = 0;
      issue_watch watch = new(target, env.vifs[target]);
      env.reset_all();
      use_short_drain();
      start_checks();
      env.slaves[target].write_at_response = 1;
      fork
        watch.run();
      join_none

      for (int round = 0; round < rounds; round++) begin
        axi_txn first;
        axi_txn second;
        axi_txn read;
        axi_txn group[$];
        int delay = $urandom_range(20, 200);
        int hold = $urandom_range(2, 10);
        bit [7:0] len = 8'($urandom_range(0, 7));
        longint start;

        // Write with AWID 5, which the slave answers after 750 tile cycles
        env.slaves[target].latency_min = 750;
        env.slaves[target].latency_max = 750;
        first = env.make(source, target, AREA_DATA, 1, round + 1);
        void'(env.fixed_shape(first, len, 3, BURST_INCR));
        first.addr[11:0] = 12'h200;
        first.id = 8'd5;
        first.fill_data();
        foreach (first.wstrb[k]) first.wstrb[k] = first.lanes(k);
        env.send(first);
        start = tb_clock::mesh_cycle;
        while (first.land_count == 0 && tb_clock::mesh_cycle - start <= response_limit()) env.wait_mesh(1);
        if (first.land_count == 0) begin
          report_case(tb_clock::mesh_cycle, $sformatf("round %0d: %s", round, first.describe()),
                      "issued on the target's m_axi", "never issued");
          stop("the first write was not issued");
        end
        env.slaves[target].latency_min = 0;
        env.slaves[target].latency_max = 0;
        env.wait_mesh(delay);

        // Pulse the mesh reset while the slave holds it
        env.note($sformatf("round %0d: mesh reset for %0d cycles, %0d cycles after tile %0d's slave took the write",
                           round, hold, delay, target));
        pulse_mesh_reset(hold);
        restore_route();
        group.push_back(first);
        wait_group(group, $sformatf("round %0d first write", round));
        check_reset_outcome(first, $sformatf("round %0d first write", round));

        // Write the same address with the same AWID, answered at once
        second = env.make(source, target, AREA_DATA, 1, round + 1);
        void'(env.fixed_shape(second, len, 3, BURST_INCR));
        second.addr = first.addr;
        second.id = 8'd5;
        second.fill_data();
        foreach (second.wstrb[k]) second.wstrb[k] = second.lanes(k);
        env.send(second);
        group.delete();
        group.push_back(second);
        wait_group(group, $sformatf("round %0d second write", round));
        check_normal(second, $sformatf("round %0d second write", round));

        // Let the slave answer the first, then read the address back
        start = tb_clock::mesh_cycle;
        while (watch.is_open(first.addr) && tb_clock::mesh_cycle - start <= response_limit()) env.wait_mesh(8);
        read = env.make(source, target, AREA_DATA, 0, round + 1);
        void'(env.fixed_shape(read, len, 3, BURST_INCR));
        read.addr = first.addr;
        env.send(read);
        group.delete();
        group.push_back(read);
        wait_group(group, $sformatf("round %0d read-back", round));
        foreach (read.got_data[k]) begin
          if (read.got_data[k] !== second.wdata[k] && read.got_resp[k] == OKAY) begin
            report_case(read.response_cycle, $sformatf("round %0d: beat %0d of the read-back of %h", round, k, read.addr),
                        $sformatf("%h from the later write", second.wdata[k]),
                        read.got_data[k] === first.wdata[k] ? $sformatf("%h, the older write performed last", read.got_data[k]) :
                            $sformatf("%h", read.got_data[k]));
            break;
          end
        end
        env.note($sformatf("round %0d: first write %s, second %s, read-back %s", round, resp_name(first.got_resp[0]),
                           resp_name(second.got_resp[0]), resp_name(read.got_resp[0])));

        // Report the requests raised out of order in this round
        for (int i = reported; i < watch.violations.size(); i++) begin
          report_case(watch.violation_cycles[i], $sformatf("round %0d: issue order on m_axi after a mesh reset", round),
                      "every request issued before the mesh reset finished before a later request is issued",
                      watch.violations[i]);
        end
        reported = watch.violations.size();
      end
      env.note($sformatf("%0d requests raised on tile %0d's m_axi, %0d out of order", watch.raised.size(), target,
                         watch.violations.size()));
      env.wait_quiet();
    endtask

    // Mesh reset while writes and reads wait behind a partly sent write
    task automatic mesh_reset_queued();
      int rounds = 8;
      env.reset_all();
      use_short_drain();
      start_checks();

      for (int round = 0; round < rounds; round++) begin
        int source = $urandom_range(0, NT - 1);
        int target = (source + $urandom_range(1, NT - 1)) % NT;
        int hold = $urandom_range(1, 10);
        int cut;
        axi_txn first;
        axi_txn group[$];
        axi_txn later[$];
        bit ready = 0;
        longint start;
        int taken = 0;

        // Shape the ports so that handshakes follow each other closely
        env.masters[source].w_gap_percent = 90;
        env.masters[source].aw_gap_percent = 0;
        env.masters[source].ar_gap_percent = 0;
        env.masters[source].bready_percent = 100;
        env.masters[source].rready_percent = 100;
        env.slaves[target].awready_percent = 100;
        env.slaves[target].arready_percent = 100;

        // Queue a slow write and the requests behind it
        first = env.make(source, target, AREA_DATA, 1);
        void'(env.fixed_shape(first, 8'($urandom_range(3, 15)), 3, BURST_INCR));
        first.addr[11:0] = '0;
        first.fill_data();
        group.push_back(first);
        repeat ($urandom_range(1, 4)) group.push_back(env.make_quick(source, target, AREA_DATA, 1, 4));
        repeat ($urandom_range(0, 3)) group.push_back(env.make_quick(source, target, AREA_DATA, 0, 4));
        foreach (group[i]) env.send(group[i]);

        // Reset partway through the first write
        cut = $urandom_range(1, first.beats() - 1);
        start = tb_clock::mesh_cycle;
        while (!ready && tb_clock::mesh_cycle - start <= response_limit()) begin
          env.wait_tile(source, 1);
          ready = first.accepted && first.w_beats_sent >= cut;
        end
        if (!ready || first.w_beats_sent == first.beats()) begin
          report_case(tb_clock::mesh_cycle, $sformatf("round %0d setup", round),
                      $sformatf("%0d of %0d W beats of the first write taken", cut, first.beats()),
                      $sformatf("%0d taken", first.w_beats_sent));
          stop("the reset point was not reached");
        end
        env.note($sformatf("round %0d: tile %0d to tile %0d, mesh reset for %0d cycles after %0d of %0d beats, %0d requests queued",
                           round, source, target, hold, first.w_beats_sent, first.beats(), group.size()));
        pulse_mesh_reset(hold);
        env.masters[source].w_gap_percent = 20;
        env.masters[source].aw_gap_percent = 20;
        env.masters[source].ar_gap_percent = 20;
        restore_route();

        // Check every request taken before the reset ended
        wait_group(group, $sformatf("round %0d requests across the mesh reset", round));
        foreach (group[i]) begin
          if (group[i].accepted && group[i].accept_cycle <= reset_released) taken++;
          check_reset_outcome(group[i], $sformatf("round %0d", round));
          check_not_issued_after(group[i], $sformatf("round %0d", round));
        end
        env.note($sformatf("round %0d: %0d of %0d requests taken before the reset ended", round, taken, group.size()));

        // Run a write and a read after it
        later.push_back(env.make_quick(source, target, AREA_DATA, 1, 4));
        later.push_back(env.make_quick(source, target, AREA_PATTERN, 0, 4));
        foreach (later[i]) env.send(later[i]);
        wait_group(later, $sformatf("round %0d requests after the mesh reset", round));
        foreach (later[i]) check_normal(later[i], $sformatf("round %0d request after the mesh reset", round));
      end
      env.wait_quiet();
    endtask

    // Writes whose W beats come only after several mesh resets
    task automatic mesh_resets_before_w();
      int reset_counts[$] = '{4, 8};
      int failed_rounds = 0;
      env.reset_all();
      use_short_drain();
      start_checks();
      watch_targets();
      repeat (4) reset_counts.push_back($urandom_range(1, 9));
      env.note($sformatf("mesh resets in each round: %p", reset_counts));

      foreach (reset_counts[round]) begin
        int source = $urandom_range(0, NT - 1);
        int count = $urandom_range(2, 3);
        bit one_target = chance(25);
        int others[$];
        bit [7:0] ids[$];
        axi_txn group[$];
        axi_txn later[$];
        longint first_reset;
        longint start;
        bit ready = 0;
        int errors;

        // Pick the targets and distinct AWIDs
        for (int t = 0; t < NT; t++) if (t != source) others.push_back(t);
        others.shuffle();
        if (count > others.size()) count = others.size();
        while (ids.size() < count) begin
          bit [7:0] id = 8'(env.pick_id());
          if (!(id inside {ids})) ids.push_back(id);
        end

        // Raise the writes with their W beats held
        env.masters[source].w_hold = 1;
        env.masters[source].aw_gap_percent = 0;
        env.masters[source].w_gap_percent = 0;
        env.masters[source].bready_percent = 100;
        env.masters[source].rready_percent = 100;
        for (int i = 0; i < count; i++) begin
          axi_txn write = env.make_quick(source, one_target ? others[0] : others[i], AREA_DATA, 1, 8);
          write.id = ids[i];
          group.push_back(write);
          env.send(write);
        end

        // Wait for every AW handshake
        start = tb_clock::mesh_cycle;
        while (!ready && tb_clock::mesh_cycle - start <= response_limit()) begin
          env.wait_tile(source, 1);
          ready = 1;
          foreach (group[i]) if (!group[i].accepted) ready = 0;
        end
        if (!ready) begin
          foreach (group[i]) begin
            if (group[i].accepted) continue;
            report_case(tb_clock::mesh_cycle, $sformatf("round %0d setup: %s", round, group[i].describe()),
                        "its AW taken with no W beat given", "AW never taken");
          end
          stop("the writes were not accepted");
        end
        foreach (group[i]) begin
          env.note($sformatf("round %0d: AW accepted at cycle %0d, %s to tile %0d, W held", round,
                             group[i].accept_cycle, group[i].describe(), group[i].target));
        end

        // Pulse the mesh reset, each followed by 400 mesh cycles
        for (int n = 0; n < reset_counts[round]; n++) begin
          int hold = $urandom_range(2, 10);
          env.note($sformatf("round %0d: mesh reset %0d of %0d for %0d cycles", round, n + 1, reset_counts[round], hold));
          pulse_mesh_reset(hold);
          if (n == 0) first_reset = reset_asserted;
          restore_route();
          while (tb_clock::mesh_cycle - reset_released < 400) env.wait_mesh(1);
        end

        // Give the W beats, WVALID high every cycle
        env.note($sformatf("round %0d: W beats of %0d writes from tile %0d given after %0d mesh resets", round, count,
                           source, reset_counts[round]));
        env.masters[source].w_hold = 0;
        wait_group(group, $sformatf("round %0d writes whose W beats came after %0d mesh resets", round,
                                    reset_counts[round]));

        // Let any packet sent for them reach its target before checking
        env.wait_mesh(env.drain_bound());
        errors = env.scoreboard.errors;
        foreach (group[i]) begin
          string what = $sformatf("round %0d, write %0d of %0d after %0d mesh resets", round, i + 1, count,
                                  reset_counts[round]);
          check_reset_outcome(group[i], what);
          check_not_raised(group[i], first_reset, what);
        end
        if (env.scoreboard.errors != errors) failed_rounds++;
        begin
          string outcome = "";
          foreach (group[i]) outcome = {outcome, $sformatf(" %s", resp_name(group[i].got_resp[0]))};
          env.note($sformatf("round %0d: writes ended%s, %0d errors in this round", round, outcome,
                             env.scoreboard.errors - errors));
        end

        // Run a write and a read from the same tile
        env.masters[source].aw_gap_percent = 20;
        env.masters[source].w_gap_percent = 20;
        later.push_back(env.make_quick(source, others[0], AREA_DATA, 1, 8));
        later.push_back(env.make_quick(source, others[0], AREA_PATTERN, 0, 8));
        foreach (later[i]) env.send(later[i]);
        wait_group(later, $sformatf("round %0d requests after the mesh resets", round));
        foreach (later[i]) check_normal(later[i], $sformatf("round %0d request after the mesh resets", round));
        env.note($sformatf("round %0d: %s", round, env.scoreboard.summary()));
      end
      env.note($sformatf("%0d of %0d rounds failed", failed_rounds, reset_counts.size()));
      env.wait_quiet();
    endtask
  endclass
