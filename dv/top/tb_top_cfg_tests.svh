// Tests of configuration written in operation

  // LINK_CFG and ROUTE_CFG are written on every tile together while the mesh
  // runs. Every value is legal, so no healthy link may die and every
  // transaction must end once with its slave's answer.
  class top_cfg_tests extends top_tests;
    int unsigned seed;
    longint      irq_rise[NT];
    longint      death_reported[NT][4];

    function new(top_env env);
      super.new(env);
      seed = $get_initial_random_seed();
    endfunction

    // One failed check as a case line: test, seed, cycle, expected and seen
    function void report_case(longint cycle, string what, string expected, string seen);
      env.fail($sformatf("CASE test top_%s seed %0d cycle %0d: %s; expected %s; seen %s", name, seed, cycle, what,
                         expected, seen));
    endfunction

    function string link_cfg_text(bit [31:0] value);
      return $sformatf("%h (ERROR_THRESHOLD %0d, REPLAY_TIMEOUT %0d, HEARTBEAT_TIMEOUT %0d)", value, value[23:16],
                       value[15:8], value[7:0]);
    endfunction

    function string route_cfg_text(bit [31:0] value);
      return $sformatf("%h (K %0d, DETOUR_LIMIT %0d, PROBE_TTL %0d, BACKOFF_LIMIT %0d)", value, value[14:12],
                       value[11:8], value[7:0], value[23:16]);
    endfunction

    // Write one register in every tile at once, without a read-back
    task automatic write_together(bit [11:0] addr, bit [31:0] value);
      fork
        begin
          for (int t = 0; t < NT; t++) begin
            fork
              automatic int tile = t;
              env.reg_write(tile, addr, value);
            join_none
          end
          wait fork;
        end
      join
    endtask

    // Watch every tile's interrupt, which only LINK_DIED can raise here
    task automatic watch_irq();
      for (int t = 0; t < NT; t++) begin
        fork
          automatic int tile = t;
          forever begin
            @(posedge env.vifs[tile].clk);
            if (env.vifs[tile].irq === 1'b1 && irq_rise[tile] < 0) begin
              irq_rise[tile] = tb_clock::mesh_cycle;
              env.note($sformatf("tile %0d irq raised", tile));
            end
          end
        join_none
      end
    endtask

    // Start watching for deaths afresh, after every mesh reset
    task automatic arm_death_watch();
      foreach (irq_rise[t]) irq_rise[t] = -1;
      foreach (death_reported[t, m]) death_reported[t][m] = 0;
      router_watch::clear();
      router_watch::enabled = 1;
      env.write_all(REG_INT_ENABLE, 32'h1, "INT_ENABLE");
    endtask

    // Live link ends of the model that died since the watch was armed, with the first one
    // The watch also sees the ports at the mesh edge and the fused links, which are dead from the reset.
    function int deaths(output int first_tile, output int first_port, output longint first_cycle);
      int count = 0;
      first_tile = -1;
      first_port = -1;
      first_cycle = -1;
      for (int t = 0; t < NT; t++) begin
        for (int m = 0; m < 4; m++) begin
          longint at = router_watch::link_dead[t][m];
          if (at < 0 || !env.model.link_live(t, m)) continue;
          count++;
          if (first_cycle < 0 || at < first_cycle) begin
            first_tile = t;
            first_port = m;
            first_cycle = at;
          end
        end
      end
      return count;
    endfunction

    // Report link deaths not reported yet, one case for each write that caused them
    function int report_deaths(string what, longint written_at);
      int count = 0;
      int first_tile;
      int first_port;
      longint first_cycle;
      string ends = "";
      for (int t = 0; t < NT; t++) begin
        for (int m = 0; m < 4; m++) begin
          longint at = router_watch::link_dead[t][m];
          if (at < 0 || death_reported[t][m] || !env.model.link_live(t, m)) continue;
          death_reported[t][m] = 1;
          if (count++ < 8) ends = {ends, $sformatf(" tile %0d port %0d at %0d,", t, m, at)};
        end
      end
      if (count == 0) return 0;
      void'(deaths(first_tile, first_port, first_cycle));
      report_case(first_cycle, what, "no healthy link dies",
                  $sformatf("%0d link ends died,%s the first %0d mesh cycles after the write", count,
                            ends.substr(0, ends.len() - 2), first_cycle - written_at));
      return count;
    endfunction

    // No death in any register, counter or interrupt, and no link error
    task automatic check_no_death(string what);
      bit [31:0] counts[NT][8];
      int first_tile;
      int first_port;
      longint first_cycle;
      int dead_ends = deaths(first_tile, first_port, first_cycle);
      env.read_counters(counts);
      for (int t = 0; t < NT; t++) begin
        bit [31:0] rdata;
        bit slverr;
        bit [31:0] expected = fault_map_reset(t);
        longint now = tb_clock::mesh_cycle;
        env.reg_access(t, 0, REG_FAULT_MAP, 0, rdata, slverr);
        if (slverr || rdata !== expected) begin
          report_case(now, $sformatf("%s, tile %0d FAULT_MAP", what, t), $sformatf("%h (OWN_DEAD %b)", expected,
                      expected[23:20]), $sformatf("%h (OWN_DEAD %b)%s", rdata, rdata[23:20], slverr ? " with PSLVERR" : ""));
        end
        if (counts[t][4] != 0) begin
          report_case(now, $sformatf("%s, tile %0d CNT_LINK_DEATH", what, t), "0", $sformatf("%0d", counts[t][4]));
        end
        if (counts[t][0] != 0 || counts[t][1] != 0) begin
          report_case(now, $sformatf("%s, tile %0d link errors", what, t), "CNT_CRC_ERROR 0 and CNT_REPLAY 0",
                      $sformatf("CNT_CRC_ERROR %0d and CNT_REPLAY %0d", counts[t][0], counts[t][1]));
        end
        env.reg_access(t, 0, REG_INT_STATUS, 0, rdata, slverr);
        if (rdata[0] !== 1'b0) begin
          report_case(now, $sformatf("%s, tile %0d INT_STATUS.LINK_DIED", what, t), "0", "1");
        end
        if (irq_rise[t] >= 0) begin
          report_case(irq_rise[t], $sformatf("%s, tile %0d irq with LINK_DIED enabled", what, t), "irq low",
                      "irq raised");
        end
      end
      env.note($sformatf("%s: %0d link ends died, counters:", what, dead_ends));
      env.print_counters(counts);
    endtask

    // One write and one read from every tile to every tile
    task automatic all_pairs(string what, ref axi_txn sent[$]);
      for (int source = 0; source < NT; source++) begin
        for (int target = 0; target < NT; target++) begin
          axi_txn write = env.make_quick(source, target, AREA_DATA, 1, 8);
          axi_txn read = env.make_quick(source, target, chance(50) ? AREA_DATA : AREA_PATTERN, 0, 8);
          env.send(write);
          env.send(read);
          sent.push_back(write);
          sent.push_back(read);
        end
      end
      env.wait_quiet(what);
    endtask

    // Every transaction of a list ended once with OKAY on every beat
    function int check_okay(string what, axi_txn sent[$]);
      int wrong = 0;
      foreach (sent[i]) begin
        axi_txn txn = sent[i];
        bit okay = txn.done && txn.got_resp.size() != 0;
        string seen = txn.done ? "" : "no response";
        foreach (txn.got_resp[k]) begin
          if (txn.got_resp[k] != OKAY) begin
            okay = 0;
            seen = $sformatf("%s on beat %0d", resp_name(txn.got_resp[k]), k);
            break;
          end
        end
        if (okay) continue;
        if (wrong++ == 0) begin
          report_case(txn.done ? txn.response_cycle : tb_clock::mesh_cycle,
                      $sformatf("%s, %s from tile %0d to tile %0d", what, txn.write ? "write" : "read", txn.source,
                                txn.target), "OKAY from the target slave", seen);
        end
      end
      if (wrong > 1) begin
        report_case(tb_clock::mesh_cycle, what, $sformatf("OKAY for all %0d transactions", sent.size()),
                    $sformatf("%0d ended otherwise", wrong));
      end
      return wrong;
    endfunction

    // HEARTBEAT_TIMEOUT lowered on every tile together on an idle mesh
    // HEARTBEAT_TIMEOUT 8 is reached with REPLAY_TIMEOUT 8, the lowest replay
    // timeout that causes no replays, so it is not below the replay timeout.
    // Each pair of writes is repeated from a fresh mesh, and each trial starts
    // the lowering at another point of the idle links' heartbeat period
    // (HEARTBEAT_TIMEOUT / 4 of the first value), so the trials cover the period.
    task automatic link_cfg_lower();
      bit [31:0] first[2] = '{32'h0010_0F40, 32'h0010_0840};
      bit [31:0] lower[2] = '{32'h0010_0F0F, 32'h0010_0809};
      int trials = count(4);
      env.full_speed_ports();
      env.reset_all();
      watch_irq();
      for (int run = 0; run < 2 * trials; run++) begin
        int step = run / trials;
        longint written_at;
        axi_txn sent[$];
        string what = $sformatf("LINK_CFG %h then %h", first[step], lower[step]);
        int period = first[step][7:0] / 4;
        int stride = period / trials > 0 ? period / trials : 1;
        int offset = (run % trials * period / trials + $urandom_range(0, stride - 1)) % period;
        int delay = 20 * first[step][7:0];
        if (run != 0) begin
          env.mesh_reset(20);
          env.wait_mesh(50 + $urandom_range(0, 63));
        end
        arm_death_watch();

        // Settle on the first value
        env.note($sformatf("trial %0d of %0d: LINK_CFG %s on every tile, held %0d mesh cycles", run % trials + 1,
                           trials, link_cfg_text(first[step]), delay));
        written_at = tb_clock::mesh_cycle;
        write_together(REG_LINK_CFG, first[step]);
        env.wait_mesh(delay);
        while (tb_clock::mesh_cycle % period != offset) env.wait_mesh(1);
        void'(report_deaths($sformatf("idle mesh after LINK_CFG %h", first[step]), written_at));

        // Lower the heartbeat timeout and stay idle
        env.note($sformatf("LINK_CFG %s on every tile, starting at cycle %0d of the %0d-cycle heartbeat period",
                           link_cfg_text(lower[step]), offset, period));
        written_at = tb_clock::mesh_cycle;
        write_together(REG_LINK_CFG, lower[step]);
        env.wait_mesh(1000);
        void'(report_deaths($sformatf("idle mesh, %s", what), written_at));
        check_no_death($sformatf("idle after %s", what));

        // Send through every link and check the answers
        all_pairs($sformatf("requests after %s", what), sent);
        void'(check_okay($sformatf("requests after %s", what), sent));
        env.wait_mesh(500);
        void'(report_deaths($sformatf("idle mesh after the requests, %s", what), written_at));
        check_no_death($sformatf("after the requests, %s", what));
      end
    endtask

    // Legal LINK_CFG, biased to short timeouts where a lowering bites
    // HEARTBEAT_TIMEOUT is kept above REPLAY_TIMEOUT and REPLAY_TIMEOUT at 8 or above.
    function bit [31:0] draw_link_cfg();
      int replay = chance(60) ? $urandom_range(8, 16) : $urandom_range(8, 200);
      int heartbeat = chance(60) ? $urandom_range(replay + 1, replay + 24) : $urandom_range(replay + 1, 255);
      int threshold = chance(50) ? 16 : $urandom_range(1, 255);
      return {8'h00, 8'(threshold), 8'(replay), 8'(heartbeat)};
    endfunction

    // Random requests from every tile, a few each
    task automatic burst_traffic(int per_tile, ref axi_txn sent[$]);
      for (int source = 0; source < NT; source++) begin
        for (int i = 0; i < per_tile; i++) begin
          axi_txn txn = env.make_quick(source, $urandom_range(0, NT - 1), chance(70) ? AREA_DATA : AREA_PATTERN,
                                       chance(50), 8);
          env.send(txn);
          sent.push_back(txn);
        end
      end
    endtask

    // Legal LINK_CFG values in random order, each held for a random time, with traffic between the writes
    task automatic link_cfg_random();
      bit [31:0] values[$] = '{32'h0010_1840, 32'h0010_0F40, 32'h0010_0F10, 32'h0010_0840, 32'h0010_0809};
      int rounds = count(16);
      bit [31:0] previous = 32'h0010_1840;
      axi_txn sent[$];
      while (values.size() < rounds) values.push_back(draw_link_cfg());
      values.shuffle();
      env.randomize_ports();
      env.reset_all();
      watch_irq();
      arm_death_watch();
      env.note($sformatf("%0d legal LINK_CFG values in random order", values.size()));

      foreach (values[i]) begin
        int hold = $urandom_range(50, 1500);
        bit busy = chance(60);
        bit drain = chance(50);
        longint written_at = tb_clock::mesh_cycle;
        bit [31:0] replaced = previous;
        env.note($sformatf("round %0d of %0d: LINK_CFG %s on every tile, held %0d mesh cycles%s", i + 1,
                           values.size(), link_cfg_text(values[i]), hold, busy ? " with traffic" : " idle"));
        write_together(REG_LINK_CFG, values[i]);
        previous = values[i];
        if (busy) burst_traffic($urandom_range(2, 10), sent);
        env.wait_mesh(hold);
        if (drain) env.wait_quiet($sformatf("round %0d traffic", i + 1));
        if (report_deaths($sformatf("LINK_CFG %h then %h on every tile", replaced, values[i]), written_at) != 0) break;
      end

      // Check the last value, the answers and the registers
      env.reg_check(0, REG_LINK_CFG, previous, "LINK_CFG");
      env.wait_quiet("traffic between the LINK_CFG writes");
      void'(check_okay("traffic between the LINK_CFG writes", sent));
      env.wait_mesh(1000);
      void'(report_deaths($sformatf("idle mesh after LINK_CFG %h", previous), tb_clock::mesh_cycle - 1000));
      check_no_death("after the LINK_CFG sequence");
    endtask

    // Legal ROUTE_CFG: K 0 to 4, DETOUR_LIMIT 2 to 15, PROBE_TTL 8 to 255, BACKOFF_LIMIT 0 to 255
    function bit [31:0] draw_route_cfg();
      bit [31:0] value = '0;
      value[23:16] = 8'($urandom_range(0, 255));
      value[14:12] = 3'($urandom_range(0, 4));
      value[11:8] = 4'($urandom_range(2, 15));
      value[7:0] = 8'($urandom_range(8, 255));
      return value;
    endfunction

    // ROUTE_CFG changed on every tile together while circuits run around a fused link
    task automatic route_cfg_churn();
      int per_tile = count(NT > 4 ? 120 : 300);
      real rate = 0.1 * 1876.0 / 2500.0;
      int changes = 0;
      int hot = -1;
      bit done = 0;
      bit writing = 0;
      real mean;
      real load;
      bit [31:0] counts[NT][8];
      axi_txn sent[$];

      // Fuse links that leave the mesh connected
      // On 2 x 2 the fused link is vertical, because XY routing then sends the
      // packets of two input ports around it from one switch router, and only
      // circuits that meet each other set claims.
      if (NT == 4) begin
        env.model.clear_faults();
        hot = $urandom_range(0, 1);
        env.model.set_link(hot, 2, 1, 0);
        hot += 2;
      end else if (!env.draw_dead_links(2, 2)) begin
        return;
      end
      env.apply_fuses();
      env.randomize_ports();
      env.reset_all();

      // Bound the watchdog by the largest budgets that may be drawn
      env.probe_ttl = 255;
      env.backoff_limit = 255;
      env.stall_limit = 2 * 32'h1000 + 1000;
      env.report_every = 2000;
      env.note($sformatf("fuses:%s; %0d transactions per tile at 0.1 per tile cycle while ROUTE_CFG changes",
                         env.model.describe_faults(), per_tile));

      // Write a new ROUTE_CFG to every tile every 20 to 400 mesh cycles
      fork
        begin
          while (!done) begin
            bit [31:0] value;
            longint started;
            env.wait_mesh($urandom_range(20, 400));
            if (done) break;
            value = draw_route_cfg();
            writing = 1;
            started = tb_clock::mesh_cycle;
            write_together(REG_ROUTE_CFG, value);
            writing = 0;
            changes++;
            env.note($sformatf("ROUTE_CFG change %0d: %s on every tile in %0d mesh cycles, %0d probe hops so far",
                               changes, route_cfg_text(value), tb_clock::mesh_cycle - started, link_watch::probes));
          end
        end
      join_none
      traffic_phase("traffic through the ROUTE_CFG changes", per_tile, rate, $urandom(), hot, 40, mean, load);
      done = 1;
      while (writing) env.wait_mesh(1);
      env.print_probe_traffic("ROUTE_CFG changes");

      // Check that the changes met circuits and that every transaction ended with OKAY
      env.note($sformatf("%0d ROUTE_CFG changes during the traffic", changes));
      if (changes < 4) begin
        report_case(tb_clock::mesh_cycle, "ROUTE_CFG changes inside the traffic", "at least 4",
                    $sformatf("%0d", changes));
      end
      if (link_watch::probes == 0) begin
        report_case(tb_clock::mesh_cycle, "probe hops during the ROUTE_CFG changes", "at least one", "none");
      end
      foreach (env.scoreboard.by_key[key]) sent.push_back(env.scoreboard.by_key[key]);
      void'(check_okay("traffic through the ROUTE_CFG changes", sent));
      env.read_counters(counts);
      env.print_counters(counts);
      for (int t = 0; t < NT; t++) begin
        if (counts[t][4] != 0) begin
          report_case(tb_clock::mesh_cycle, $sformatf("tile %0d CNT_LINK_DEATH", t), "0", $sformatf("%0d", counts[t][4]));
        end
      end
    endtask
  endclass
