// Circuit testbench tests

package tb_circuit_test_pkg;
  import lnc_pkg::*;
  import tb_circuit_pkg::*;

  // Link cut that waits for a packet to cross a hop
  class tb_circuit_trigger;
    int hop = -1;
    longint key;
    int index;
    bit probe;
    bit recovery_only;
    int avoid_sender = -1;
    int only_sender = -1;
    cut_mode_e mode;
    bit fired = 0;
    int fired_hop = -1;
    longint fired_cycle = -1;
  endclass

  // Sources, sinks, model, scoreboard and tests
  class tb_circuit_env;
    tb_circuit_config cfg;
    virtual tb_circuit_if bus;
    tb_circuit_board board;
    tb_circuit_faults faults;
    tb_circuit_monitor monitor;
    tb_circuit_source sources[$];
    tb_circuit_sink sinks[$];
    tb_circuit_rng rng;
    tb_circuit_trigger triggers[$];
    string name;
    longint cycle = 0;
    longint limit = 200_000;
    longint report_period = 5_000;
    longint last_activity = 0;
    bit running = 0;
    int seq_next[int unsigned];

    // Router events summed over the mesh
    longint launched = 0;
    longint nacks = 0;
    longint kills = 0;
    longint decerr_events = 0;
    longint dropped_events = 0;
    longint link_deaths = 0;
    longint launched_at[MAX_TILES];

    // Links being killed, until both ends report the death
    int dying[$];
    longint dying_since[$];

    // Packet generation
    bit generate_on = 0;
    int unsigned rate_ppm = 0;
    int unsigned min_length = 1;
    int unsigned max_length = 1;
    bit allow_self = 0;
    int unsigned endpoints[$];
    int budget = -1;

    function new(tb_circuit_config cfg, virtual tb_circuit_if bus, string name);
      this.cfg = cfg;
      this.bus = bus;
      this.name = name;
      board = new(cfg);
      faults = new(cfg);
      monitor = new(cfg, bus, board);
      rng = new(1);
      for (int unsigned t = 0; t < cfg.tiles(); t++) begin
        tb_circuit_source source = new(cfg, bus, board, t);
        tb_circuit_sink   sink = new(cfg, bus, board, t);
        sources.push_back(source);
        sinks.push_back(sink);
      end
    endfunction

    function void note(string text);
      tb_circuit_log::note(text);
    endfunction

    function void fail(string what, string expected, string seen);
      tb_circuit_log::fail(what, expected, seen);
    endfunction

    // ------------------------------------------------------------ cycle work

    // Take the outputs of the cycle that ends
    function void sample_outputs();
      tb_circuit_log::cycle = cycle;
      if (!running) begin
        if (bus.rst_n === 1'b1) monitor.sample(cycle);
        cycle++;
        return;
      end
      for (int unsigned t = 0; t < cfg.tiles(); t++) begin
        router_events_t events = bus.events[t];
        sources[t].take_credit();
        if (sinks[t].take_flit(cycle)) last_activity = cycle;
        if (events.probe.launched === 1'b1) begin
          launched++;
          launched_at[t]++;
        end
        if (events.probe.nack === 1'b1) nacks++;
        if (events.probe.kill === 1'b1) kills++;
        decerr_events += int'(events.probe.decerr_notice);
        dropped_events += int'(events.probe.class1_dropped);
        if (events.probe !== '0) last_activity = cycle;
        for (int m = 0; m < 4; m++) if (events.link_died[m] === 1'b1) link_deaths++;
      end
      monitor.sample(cycle);
      if (monitor.crossings.size() != 0) last_activity = cycle;
      check_triggers();
      check_dying();
      if (cycle >= limit) begin
        fail("watchdog", $sformatf("the test done by cycle %0d", limit), "still running");
        finish();
      end
      if (report_period != 0 && cycle % report_period == 0) progress();
      cycle++;
    endfunction

    function void drive_inputs();
      if (!running) return;
      if (generate_on) generate_packets();
      for (int unsigned t = 0; t < cfg.tiles(); t++) begin
        sources[t].drive(cycle);
        sinks[t].drive(cycle);
      end
    endfunction

    function void progress();
      int unsigned at_risk;
      int unsigned waiting = board.waiting(at_risk);
      note($sformatf(
           "injected %0d delivered %0d notices %0d waiting %0d at risk %0d probes %0d",
           board.injected,
           board.delivered,
           board.notices,
           waiting,
           at_risk,
           launched
           ));
    endfunction

    task wait_cycles(int unsigned count);
      repeat (count) @(posedge bus.clk);
    endtask

    // ------------------------------------------------------------ mesh setup

    function void set_route(int k, int ttl, int detour, int backoff);
      cfg.route.k_distance = 3'(k);
      cfg.route.probe_ttl = 8'(ttl);
      cfg.route.detour_limit = 4'(detour);
      cfg.route.backoff_limit = 8'(backoff);
    endfunction

    function void drive_static();
      for (int t = 0; t < MAX_TILES; t++) begin
        bus.inject_valid[t] = 1'b0;
        bus.inject_sb[t] = '0;
        bus.inject_data[t] = '0;
        bus.eject_credit[t] = '0;
        bus.link_cut[t] = '0;
        bus.link_corrupt[t] = '0;
        bus.soft_link_dead[t] = '0;
        bus.cfg[t] = cfg.route;
        bus.fuse_tile_dead[t] = 1'b0;
        bus.fuse_link_dead[t] = '0;
        bus.fuse_neighbor_dead[t] = '0;
        bus.fuse_neighbor_link_dead[t] = '0;
      end
      for (int t = 0; t < int'(cfg.tiles()); t++) begin
        bus.fuse_tile_dead[t] = faults.tile_dead[t];
        bus.fuse_link_dead[t] = faults.fuse_link_dead(t);
        bus.fuse_neighbor_dead[t] = faults.fuse_neighbor_dead(t);
        bus.fuse_neighbor_link_dead[t] = faults.fuse_neighbor_link_dead(t);
      end
    endfunction

    // Reset the mesh with the fuses of the fault model, then check the fault maps
    task reset_mesh();
      running = 0;
      generate_on = 0;
      bus.rst_n = 1'b0;
      drive_static();
      foreach (sources[t]) sources[t].reset();
      foreach (sinks[t]) sinks[t].reset();
      monitor.reset();
      board.clear();
      triggers.delete();
      dying.delete();
      dying_since.delete();
      launched = 0;
      nacks = 0;
      kills = 0;
      decerr_events = 0;
      dropped_events = 0;
      link_deaths = 0;
      foreach (launched_at[t]) launched_at[t] = 0;
      repeat (8) @(posedge bus.clk);
      @(negedge bus.clk) bus.rst_n = 1'b1;
      repeat (48) @(posedge bus.clk);
      running = 1;
      last_activity = cycle;
      note($sformatf("out of reset on %s, faults%s", cfg.describe(), faults.describe()));
      check_fault_maps();
    endtask

    function void check_fault_maps();
      for (int t = 0; t < int'(cfg.tiles()); t++) begin
        fault_map_t want;
        want.own_dead = faults.fuse_link_dead(t);
        want.neighbor_router_dead = faults.fuse_neighbor_dead(t);
        want.neighbor_dead = faults.fuse_neighbor_link_dead(t);
        if (bus.fault_map[t] !== want) begin
          fail($sformatf("tile %s fault map after reset", cfg.name(t)), $sformatf("%h", want),
               $sformatf("%h", bus.fault_map[t]));
        end
        if (bus.router_dead[t] !== faults.tile_dead[t]) begin
          fail($sformatf("tile %s router_dead after reset", cfg.name(t)), $sformatf(
               "%0d", faults.tile_dead[t]), $sformatf("%0d", bus.router_dead[t]));
        end
      end
    endfunction

    function int tile(int x, int y);
      return cfg.tile_at(x, y);
    endfunction

    // ------------------------------------------------------------ packets

    function tb_circuit_packet make_packet(int unsigned src, int unsigned dst, logic mclass,
                                           int unsigned length, logic qos = 1'b0);
      tb_circuit_packet packet = new();
      if (!seq_next.exists(src)) seq_next[src] = 0;
      packet.src = src;
      packet.dst = dst;
      packet.src_coord = cfg.coord(src);
      packet.dst_coord = cfg.coord(dst);
      packet.mclass = mclass;
      packet.qos = qos;
      packet.length = length;
      packet.seq = seq_next[src] % 65536;
      seq_next[src]++;
      packet.created = cycle;
      packet.expect_outcome = faults.outcome(src, dst, mclass);
      packet.switch_at = faults.switch_router(src, dst);
      return packet;
    endfunction

    function tb_circuit_packet send(int unsigned src, int unsigned dst, logic mclass,
                                    int unsigned length, logic qos = 1'b0);
      tb_circuit_packet packet = make_packet(src, dst, mclass, length, qos);
      sources[src].waiting[mclass].push_back(packet);
      return packet;
    endfunction

    function void use_live_endpoints();
      endpoints.delete();
      for (int t = 0; t < int'(cfg.tiles()); t++) if (!faults.tile_dead[t]) endpoints.push_back(t);
    endfunction

    // Create this cycle's random packets
    function void generate_packets();
      for (int i = 0; i < endpoints.size(); i++) begin
        int unsigned src = endpoints[i];
        int unsigned dst;
        if (budget == 0) return;
        if (!rng.chance(rate_ppm)) continue;
        dst = endpoints[rng.range(0, endpoints.size()-1)];
        if (!allow_self && dst == src) continue;
        void'(send(src, dst, 1'(rng.range(0, 1)), rng.range(min_length, max_length)));
        if (budget > 0) budget--;
      end
    endfunction

    function bit done(tb_circuit_packet packet);
      return packet.injected >= 0 && board.done(packet);
    endfunction

    // Wait for some packets with a limit, failing on the limit
    task wait_for(tb_circuit_packet packets[$], longint cycles, string what);
      longint stop = cycle + cycles;
      bit all_done = 0;
      while (!all_done && cycle < stop) begin
        @(posedge bus.clk);
        all_done = 1;
        foreach (packets[i]) if (!done(packets[i]) && !packets[i].at_risk) all_done = 0;
      end
      if (!all_done) begin
        foreach (packets[i]) begin
          if (done(packets[i]) || packets[i].at_risk) continue;
          fail({what, ": ", packets[i].describe()}, $sformatf("its answer within %0d cycles", cycles
               ), "nothing");
        end
      end
    endtask

    function bit sources_idle();
      foreach (sources[t]) if (!sources[t].idle()) return 0;
      return 1;
    endfunction

    // Stop traffic and wait until every packet is answered, within a bound
    task drain(longint bound, string what);
      longint start = cycle;
      longint stop = cycle + bound;
      int unsigned waiting;
      int unsigned at_risk;
      generate_on = 0;
      forever begin
        waiting = board.waiting(at_risk);
        if (sources_idle() && waiting == 0 && dropped_events >= board.dropped_expected_count() &&
            (at_risk == 0 || cycle - last_activity > 1000)) begin
          break;
        end
        if (cycle >= stop) begin
          fail({what, ": network did not empty"}, $sformatf(
               "every packet answered within %0d cycles", bound), $sformatf(
               "%0d waiting, %0d at risk, %0d of %0d drops seen",
               waiting,
               at_risk,
               dropped_events,
               board.dropped_expected_count()
               ));
          report_waiting();
          break;
        end
        @(posedge bus.clk);
      end
      note($sformatf("%s: drained in %0d cycles (bound %0d)", what, cycle - start, bound));
      foreach (sinks[t]) sinks[t].hold_until = -1;
      wait_cycles(40);
      board.account(dropped_events, decerr_events);
      note($sformatf(
           "%s: %0d packets, %0d delivered (%0d poisoned), %0d notices, %0d at risk, %0d unsure",
           what,
           board.injected,
           board.delivered,
           board.poisoned,
           board.notices,
           board.at_risk_count(),
           board.unsure_count()
           ));
      note($sformatf(
           "%s: probe events launched %0d nack %0d kill %0d decerr %0d dropped %0d",
           what,
           launched,
           nacks,
           kills,
           decerr_events,
           dropped_events
           ));
      note($sformatf(
           "%s: on the links %0d probes, %0d NACK, %0d KILL, %0d COMPLETE, %0d ABORT",
           what,
           monitor.probes,
           monitor.nacks,
           monitor.kills,
           monitor.completes,
           monitor.aborts
           ));
    endtask

    function void report_waiting();
      int shown = 0;
      foreach (board.packets[i]) begin
        tb_circuit_packet packet = board.packets[i];
        if (packet.injected < 0 || board.done(packet) || shown >= 8) continue;
        note($sformatf(
             "waiting: %s injected at %0d, expected %s, switch router %s",
             packet.describe(),
             packet.injected,
             packet.expect_outcome.name(),
             cfg.name(
                 packet.switch_at
             )
             ));
        shown++;
      end
    endfunction

    // ------------------------------------------------------------ link deaths

    function void cut_link(int tile_index, int index, cut_mode_e mode);
      int other = cfg.neighbor(tile_index, index);
      int back = opposite(index);
      case (mode)
        CUT_ONE: bus.link_cut[tile_index][index] = 1'b1;
        CUT_BOTH: begin
          bus.link_cut[tile_index][index] = 1'b1;
          bus.link_cut[other][back] = 1'b1;
        end
        default: begin
          bus.link_corrupt[tile_index][index] = 1'b1;
          bus.link_corrupt[other][back] = 1'b1;
        end
      endcase
      faults.kill_link(tile_index, index);
      monitor.stop_checking(tile_index, index);
      foreach (sinks[t]) sinks[t].deaths = 1;
      dying.push_back(tile_index * 4 + index);
      dying_since.push_back(cycle);
      note($sformatf(
           "link %s-%s killed (%s), %0d packets at risk",
           cfg.name(
               tile_index
           ),
           cfg.name(
               other
           ),
           mode.name(),
           monitor.mark_at_risk(
               tile_index, index
           )
           ));
    endfunction

    function void cut_link_xy(int x0, int y0, int x1, int y1, cut_mode_e mode);
      int a = tile(x0, y0);
      cut_link(a, cfg.index_toward(a, tile(x1, y1)), mode);
    endfunction

    // Re-mark packets at risk while the death spreads, and report it once both ends see it
    function void check_dying();
      for (int i = dying.size() - 1; i >= 0; i--) begin
        int t = dying[i] / 4;
        int m = dying[i] % 4;
        int other = cfg.neighbor(t, m);
        bit near_dead = bus.link_dead[t][m] === 1'b1;
        bit far_dead = bus.link_dead[other][opposite(m)] === 1'b1;
        if (near_dead || far_dead) void'(monitor.mark_at_risk(t, m));
        if (near_dead && far_dead && cycle - dying_since[i] > 2000) begin
          dying.delete(i);
          dying_since.delete(i);
        end
      end
    endfunction

    task wait_link_dead(int tile_index, int index, longint cycles);
      int other = cfg.neighbor(tile_index, index);
      longint stop = cycle + cycles;
      while (cycle < stop && !(bus.link_dead[tile_index][index] === 1'b1 &&
                               bus.link_dead[other][opposite(
          index
      )] === 1'b1)) begin
        @(posedge bus.clk);
      end
      if (cycle >= stop) begin
        fail($sformatf("link %s-%s death", cfg.name(tile_index), cfg.name(other)), $sformatf(
             "both ends dead within %0d cycles", cycles), $sformatf(
             "link_dead %b and %b",
             bus.link_dead[tile_index][index],
             bus.link_dead[other][opposite(
                 index
             )]
             ));
      end else begin
        note($sformatf("link %s-%s dead at both ends", cfg.name(tile_index), cfg.name(other)));
      end
    endtask

    function tb_circuit_trigger arm(int hop, tb_circuit_packet packet, int index, bit probe,
                                    cut_mode_e mode);
      tb_circuit_trigger trigger = new();
      trigger.hop   = hop;
      trigger.key   = packet.key();
      trigger.index = index;
      trigger.probe = probe;
      trigger.mode  = mode;
      triggers.push_back(trigger);
      return trigger;
    endfunction

    function void check_triggers();
      foreach (triggers[i]) begin
        tb_circuit_trigger trigger = triggers[i];
        if (trigger.fired) continue;
        foreach (monitor.crossings[c]) begin
          int h = monitor.crossings[c].hop;
          if (monitor.crossings[c].key != trigger.key) continue;
          if (monitor.crossings[c].probe != trigger.probe) continue;
          if (monitor.crossings[c].index != trigger.index) continue;
          if (trigger.hop >= 0 && h != trigger.hop) continue;
          if (trigger.recovery_only && !monitor.crossings[c].recovery) continue;
          if (h / 4 == trigger.avoid_sender) continue;
          if (trigger.only_sender >= 0 && h / 4 != trigger.only_sender) continue;
          trigger.fired = 1;
          trigger.fired_hop = h;
          trigger.fired_cycle = cycle;
          cut_link(h / 4, h % 4, trigger.mode);
          break;
        end
      end
    endfunction

    function int hop(int x0, int y0, int x1, int y1);
      int a = tile(x0, y0);
      return a * 4 + cfg.index_toward(a, tile(x1, y1));
    endfunction

    // ------------------------------------------------------------ verdict

    function void finish();
      if (tb_circuit_log::errors != 0) begin
        $display("FAIL %s", name);
        $fatal(1, "%s: %0d cases", name, tb_circuit_log::errors);
      end
      $display("PASS %s", name);
      $finish;
    endfunction

    task run(string test);
      tb_circuit_log::test = name;
      tb_circuit_log::seed = $get_initial_random_seed();
      rng.reseed(tb_circuit_log::seed);
      note($sformatf("seed %0d", tb_circuit_log::seed));
      case (test)
        "smoke": test_smoke();
        "boot_link": test_boot_link();
        "mixed_k": test_mixed_k();
        "case": test_case();
        "cache_fault": test_cache_fault();
        "last_rvc": test_last_rvc();
        "budget_backtrack": test_budget_backtrack();
        "review_row7": test_review_row7();
        "unreachable": test_unreachable();
        "fused_detour": test_fused_detour();
        "drain": test_drain();
        "death_worm": test_death_worm();
        "death_circuit": test_death_circuit();
        "death_router": test_death_router();
        "use_case1": test_use_case1();
        "reroute": test_reroute();
        "notice_dead_port": test_notice_dead_port();
        "probe_timing": test_probe_timing();
        "read_on": test_read_on();
        default: $fatal(1, "unknown test '%s'", test);
      endcase
      finish();
    endtask

    function int plusarg(string name, int fallback);
      int value;
      if ($value$plusargs({name, "=%d"}, value)) return value;
      return fallback;
    endfunction

    function void route_from_plusargs(int k, int ttl, int detour, int backoff);
      set_route(plusarg("k", k), plusarg("ttl", ttl), plusarg("detour", detour), plusarg(
                "backoff", backoff));
    endfunction

    // Check that no circuit was used in a fault-free phase
    function void expect_no_probes(string what);
      if (launched != 0 || monitor.probes != 0 || monitor.recovery_flits != 0) begin
        fail({what, ": circuit activity without faults"}, "no probe and no recovery VC flit",
             $sformatf(
             "%0d launches, %0d probes and %0d recovery flits on links",
             launched,
             monitor.probes,
             monitor.recovery_flits
             ));
      end
    endfunction

    // ------------------------------------------------------------ tests

    // Random traffic on a fault-free mesh
    task test_smoke();
      int packets = plusarg("packets", 400);
      route_from_plusargs(2, 128, 6, 64);
      faults.clear();
      reset_mesh();
      limit = cycle + 100 * packets + 20_000;
      use_live_endpoints();
      allow_self = 1;
      min_length = 1;
      max_length = 12;
      rate_ppm = 20_000;
      budget = packets / 2;
      generate_on = 1;
      while (budget != 0) @(posedge bus.clk);
      note("first half offered, sinks now hold credits now and then");
      rate_ppm = 60_000;
      budget   = packets - packets / 2;
      while (budget != 0) begin
        if (rng.chance(20_000)) sinks[rng.range(0, cfg.tiles()-1)].hold_until = cycle + 40;
        @(posedge bus.clk);
      end
      drain(20_000, "smoke");
      expect_no_probes("smoke");
    endtask

    // One dead link on the XY path at boot, packets of every length through the circuit
    task test_boot_link();
      int ks[$];
      int k = plusarg("k", -1);
      if (k < 0) ks = '{0, 1, 2, 3, 4};
      else ks.push_back(k);
      foreach (ks[i]) begin
        tb_circuit_packet packets[$];
        int lengths[4] = '{1, 2, cfg.depth_normal + 4, 3 * cfg.depth_normal};
        route_from_plusargs(ks[i], 128, 6, 64);
        cfg.route.k_distance = 3'(ks[i]);
        faults.clear();
        faults.fuse_link_xy(1, 1, 2, 1);
        reset_mesh();
        limit = cycle + 60_000;

        // Send one packet at a time through the circuit, both ways and both classes
        for (int c = 0; c < 2; c++) begin
          foreach (lengths[l]) begin
            tb_circuit_packet packet;
            packet = send(tile(0, 1), tile(3, 1), 1'(c), lengths[l]);
            wait_for('{packet}, 3000, "one packet at a time");
            note($sformatf(
                 "K %0d: %s in %0d cycles on VC %0d",
                 ks[i],
                 packet.describe(),
                 packet.tail_out - packet.injected,
                 packet.eject_vc
                 ));
            packet = send(tile(3, 1), tile(0, 1), 1'(c), lengths[l]);
            wait_for('{packet}, 3000, "one packet at a time");
          end
        end

        // Send them together with crossing traffic
        for (int n = 0; n < 4; n++) begin
          foreach (lengths[l]) begin
            packets.push_back(send(tile(0, 1), tile(3, 1), 1'(n % 2), lengths[l]));
            packets.push_back(send(tile(1, 1), tile(2, 1), 1'(n / 2 % 2), lengths[l]));
            packets.push_back(send(tile(3, 1), tile(0, 1), 1'(n % 2), lengths[l]));
          end
        end
        use_live_endpoints();
        rate_ppm = 10_000;
        min_length = 1;
        max_length = 8;
        budget = 80;
        generate_on = 1;
        wait_for(packets, 20_000, "packets together");
        while (budget != 0) @(posedge bus.clk);
        drain(cfg.b_drain(), $sformatf("boot link K %0d", ks[i]));
        if (launched == 0) fail($sformatf("K %0d: probe launches", ks[i]), "some", "none");
      end
    endtask

    // Tiles with different K, circuits through all of them
    task test_mixed_k();
      tb_circuit_packet packets[$];
      int lengths[$] = '{2};
      int used = 0;
      bit full = plusarg("full", 0) != 0;
      if (full) lengths = '{1, 2, cfg.depth_normal + 4, 3 * cfg.depth_normal};
      route_from_plusargs(2, 128, 6, 64);
      faults.clear();
      faults.fuse_link_xy(1, 1, 2, 1);
      faults.fuse_link_xy(2, 2, 2, 3);
      reset_mesh();

      // Give every tile its own K before any traffic
      for (int t = 0; t < int'(cfg.tiles()); t++) begin
        bus.cfg[t].k_distance = 3'((t % int'(cfg.mesh_x) + 2 * (t / int'(cfg.mesh_x))) % 5);
      end
      monitor.check_probe_k = 1;
      note("K per tile is (x + 2 y) mod 5");
      limit = cycle + 80_000;

      // Send one packet at a time each way through both faults
      for (int c = 0; c < 2; c++) begin
        foreach (lengths[l]) begin
          tb_circuit_packet packet;
          packet = send(tile(0, 1), tile(3, 1), 1'(c), lengths[l]);
          wait_for('{packet}, 3000, "mixed K, one packet at a time");
          packet = send(tile(3, 1), tile(0, 1), 1'(c), lengths[l]);
          wait_for('{packet}, 3000, "mixed K, one packet at a time");
          packet = send(tile(2, 0), tile(2, 3), 1'(c), lengths[l]);
          wait_for('{packet}, 3000, "mixed K, one packet at a time");
        end
      end

      // Send them together, with random traffic in the full run
      for (int n = 0; n < (full ? 4 : 2); n++) begin
        foreach (lengths[l]) begin
          packets.push_back(send(tile(0, 1), tile(3, 1), 1'(n % 2), lengths[l]));
          packets.push_back(send(tile(3, 1), tile(0, 1), 1'(n / 2 % 2), lengths[l]));
          packets.push_back(send(tile(2, 3), tile(2, 0), 1'(n % 2), lengths[l]));
        end
      end
      if (full) begin
        use_live_endpoints();
        rate_ppm = 10_000;
        min_length = 1;
        max_length = 8;
        budget = 80;
        generate_on = 1;
      end
      wait_for(packets, 20_000, "mixed K, packets together");
      while (full && budget != 0) @(posedge bus.clk);
      drain(cfg.b_drain(), "mixed K");

      // Check that circuits of several K values ran
      foreach (monitor.probe_k_count[k]) begin
        if (monitor.probe_k_count[k] == 0) continue;
        used++;
        note($sformatf("probes carrying K %0d: %0d", k, monitor.probe_k_count[k]));
      end
      if (used < 3) begin
        fail("circuits of several K values", "probes of at least 3 K values", $sformatf(
             "%0d K values", used));
      end
    endtask

    // Model counterexamples on 3 x 3, one test each
    task test_case();
      string which;
      if (!$value$plusargs("case=%s", which)) which = "tail_release_complete";
      case (which)
        "busy_ttl_reachable": case_busy_ttl_reachable();
        "busy_ttl_unreachable": case_busy_ttl_unreachable();
        "cut_off_busy": case_cut_off_busy();
        "cut_fragment_complete": case_cut_fragment_complete();
        "pipe_no_bypass": case_pipe(0);
        "pipe_stall_only": case_pipe(1);
        "stale_claim": case_stale_claim();
        "stale_fragment_refusal": case_stale_fragment_refusal();
        "switch_port_retry": case_switch_port_retry();
        "tail_release_complete": case_tail_release_complete();
        default: $fatal(1, "unknown case '%s'", which);
      endcase
    endtask

    // Packets through (0,0) after a case, to show that every recovery VC came back
    task follow_up(int src, int dst, string what);
      tb_circuit_packet packets[$];
      for (int n = 0; n < 4; n++) begin
        packets.push_back(send(src, dst, 1'b0, 1 + n));
        wait_cycles(3);
      end
      wait_for(packets, cfg.b_drain(), {what, ", later packets"});
    endtask

    function void case_setup(int k);
      route_from_plusargs(k, 12, 2, 64);
      faults.clear();
    endfunction

    task case_busy_ttl_reachable();
      case_setup(0);
      faults.fuse_link_xy(0, 0, 1, 0);
      reset_mesh();
      limit = cycle + 40 * cfg.b_drain();
      for (int delay = 0; delay < 40; delay += 4) begin
        tb_circuit_packet older;
        tb_circuit_packet younger;
        younger = send(tile(0, 0), tile(2, 0), 1'b0, 1);
        wait_cycles(delay);
        older = send(tile(0, 0), tile(2, 0), 1'b0, 2);
        sinks[tile(2, 0)].hold_until = cycle + 60;
        wait_for('{older, younger}, cfg.b_drain(), $sformatf("delay %0d", delay));
      end
      drain(cfg.b_drain(), "busy_ttl_reachable");
    endtask

    // Requests from both neighbors of a cut-off tile at eight offsets, each answered within B_DECERR
    task case_busy_ttl_unreachable();
      case_setup(0);
      faults.fuse_link_xy(2, 1, 2, 2);
      faults.fuse_link_xy(1, 2, 2, 2);
      reset_mesh();
      decerr_pairs(tile(2, 1), tile(1, 2), tile(2, 2), "busy_ttl_unreachable");
      follow_up(tile(1, 2), tile(2, 1), "busy_ttl_unreachable");
      drain(cfg.b_drain(), "busy_ttl_unreachable");
    endtask

    // Two switch routers away from a cut-off tile, whose searches meet at its neighbors
    task case_cut_off_busy();
      case_setup(0);
      faults.fuse_link_xy(2, 1, 2, 2);
      faults.fuse_link_xy(1, 2, 2, 2);
      faults.fuse_link_xy(2, 0, 2, 1);
      faults.fuse_link_xy(0, 0, 1, 0);
      reset_mesh();
      decerr_pairs(tile(2, 0), tile(0, 0), tile(2, 2), "cut_off_busy");
      follow_up(tile(0, 1), tile(2, 0), "cut_off_busy");
      drain(cfg.b_drain(), "cut_off_busy");
    endtask

    // Send pairs of packets to an unreachable tile at eight offsets, each answered within B_DECERR
    // The wait goes on to NI_TIMEOUT, so a late notice is measured rather than missed.
    task decerr_pairs(int first_source, int second_source, int target, string what);
      longint worst = 0;
      limit = cycle + 40 * cfg.b_drain();
      note($sformatf("DECERR bound %0d cycles, NI_TIMEOUT %0d", cfg.b_decerr(), cfg.route.ni_timeout));
      for (int delay = 0; delay < 24; delay += 3) begin
        tb_circuit_packet first;
        tb_circuit_packet second;
        first = send(first_source, target, 1'b0, 1);
        wait_cycles(delay);
        second = send(second_source, target, 1'b0, 1);
        wait_for('{first, second}, cfg.route.ni_timeout, $sformatf("%s, delay %0d", what, delay));
        check_decerr_bound('{first, second}, $sformatf("%s, delay %0d", what, delay), worst);
      end
      note($sformatf("worst DECERR %0d cycles, bound %0d", worst, cfg.b_decerr()));
    endtask

    // Check the notice of each packet against B_DECERR, from its head on inject to the notice on eject plus 2
    function void check_decerr_bound(tb_circuit_packet packets[$], string what, ref longint worst);
      foreach (packets[i]) begin
        longint latency;
        if (packets[i].notice_out < 0) begin
          fail({what, ": ", packets[i].describe()}, $sformatf("a DECERR notice within %0d cycles", cfg.b_decerr()),
               "no notice");
          continue;
        end
        latency = packets[i].notice_out - packets[i].injected + 2;
        if (latency > worst) worst = latency;
        if (latency > cfg.b_decerr()) begin
          fail({what, ": ", packets[i].describe()}, $sformatf("a DECERR notice within %0d cycles", cfg.b_decerr()),
               $sformatf("the notice after %0d cycles", latency));
        end
      end
    endfunction

    task case_cut_fragment_complete();
      tb_circuit_packet  packet;
      tb_circuit_trigger trigger;
      case_setup(0);
      faults.fuse_link_xy(0, 0, 1, 0);
      reset_mesh();
      limit = cycle + 20 * cfg.b_drain();
      packet = send(tile(0, 0), tile(2, 0), 1'b0, 2);

      // Cut the hop out of (1,1) as the head crosses it, whichever way the circuit turned
      trigger = arm(-1, packet, 0, 0, CUT_BOTH);
      trigger.recovery_only = 1;
      trigger.only_sender = tile(1, 1);
      while (!trigger.fired && cycle < limit && !done(packet)) @(posedge bus.clk);
      if (trigger.fired) wait_link_dead(trigger.fired_hop / 4, trigger.fired_hop % 4, 1000);
      wait_cycles(600);
      if (packet.deliveries != 1 || !packet.poisoned) begin
        fail({packet.describe(), " cut behind its head"}, "one poisoned delivery", $sformatf(
             "%0d deliveries, poisoned %0d, cut at hop %s",
             packet.deliveries,
             packet.poisoned,
             trigger.fired_hop >= 0 ? monitor.hop_name(
                 trigger.fired_hop
             ) : "none"
             ));
      end
      follow_up(tile(0, 0), tile(2, 0), "cut_fragment_complete");
      drain(cfg.b_drain(), "cut_fragment_complete");
    endtask

    task case_pipe(bit stall_only);
      case_setup(1);
      faults.fuse_link_xy(0, 2, 1, 2);
      if (stall_only) begin
        faults.fuse_link_xy(2, 1, 2, 0);
        faults.fuse_link_xy(2, 1, 2, 2);
      end else begin
        faults.fuse_link_xy(0, 0, 1, 0);
        faults.fuse_link_xy(1, 0, 2, 0);
      end
      reset_mesh();
      limit = cycle + 40 * cfg.b_drain();

      // Two circuits through (1,1), one in from the west and one from the south
      for (int delay = 0; delay < 24; delay++) begin
        tb_circuit_packet west;
        tb_circuit_packet south;
        if (delay % 2 == 0) begin
          west = send(tile(0, 2), tile(2, 0), 1'b0, 2);
          wait_cycles(delay / 2);
          south = send(tile(2, 2), tile(0, 0), 1'b0, 1);
        end else begin
          south = send(tile(2, 2), tile(0, 0), 1'b0, 1);
          wait_cycles(delay / 2);
          west = send(tile(0, 2), tile(2, 0), 1'b0, 2);
        end
        wait_for('{west, south}, cfg.b_drain(), $sformatf("delay %0d", delay));
      end
      drain(cfg.b_drain(), stall_only ? "pipe_stall_only" : "pipe_no_bypass");
    endtask

    task case_stale_claim();
      tb_circuit_packet  older;
      tb_circuit_packet  younger;
      tb_circuit_trigger trigger;
      case_setup(0);
      faults.fuse_link_xy(0, 0, 1, 0);
      reset_mesh();
      limit   = cycle + 20 * cfg.b_drain();

      // Cut (1,1)-(2,1) as the older packet's probe crosses it
      older   = send(tile(0, 0), tile(2, 0), 1'b0, 2);
      trigger = arm(hop(1, 1, 2, 1), older, 0, 1, CUT_BOTH);
      wait_cycles(30);
      younger = send(tile(0, 0), tile(2, 0), 1'b0, 1);
      wait_for('{older, younger}, 2 * cfg.b_drain(), "stale_claim");
      if (!trigger.fired) note("the older probe did not cross (1,1)>(2,1), the link stays live");
      follow_up(tile(0, 0), tile(2, 0), "stale_claim");
      drain(cfg.b_drain(), "stale_claim");
    endtask

    task case_stale_fragment_refusal();
      tb_circuit_packet  packet;
      tb_circuit_trigger trigger;

      // K 4 keeps the data behind the probe while the cut link dies by heartbeat
      case_setup(4);
      faults.fuse_link_xy(0, 0, 1, 0);
      reset_mesh();
      limit   = cycle + 20 * cfg.b_drain();
      packet  = send(tile(0, 0), tile(2, 0), 1'b0, 2);
      trigger = arm(hop(0, 1, 1, 1), packet, 0, 1, CUT_BOTH);
      while (!trigger.fired && !done(packet) && cycle < limit) @(posedge bus.clk);

      // No hop past the first one commits before COMPLETE, so no data can reach the cut hop
      if (trigger.fired) begin
        note("probe crossed the hop that is cut, the packet must still arrive intact");
        packet.at_risk = 0;
      end else begin
        note("the probe did not cross (0,1)>(1,1), the link stays live");
      end
      wait_for('{packet}, 2 * cfg.b_drain(), "stale_fragment_refusal");
      follow_up(tile(0, 0), tile(2, 0), "stale_fragment_refusal");
      drain(cfg.b_drain(), "stale_fragment_refusal");
    endtask

    task case_switch_port_retry();
      tb_circuit_packet older;
      tb_circuit_packet younger;
      longint start;
      longint launches_before;
      case_setup(0);
      faults.fuse_link_xy(0, 0, 1, 0);
      reset_mesh();
      limit = cycle + 20 * cfg.b_drain();
      start = cycle;
      launches_before = launched_at[tile(0, 0)];
      older = send(tile(0, 0), tile(2, 0), 1'b0, 2);
      wait_cycles(2);
      younger = send(tile(0, 0), tile(2, 0), 1'b0, 1);
      while (older.tail_out < 0 && cycle - start < cfg.b_drain()) @(posedge bus.clk);
      wait_cycles(20);
      note($sformatf(
           "%0d probe launches at (0,0) while the older circuit held its port",
           launched_at[tile(
               0, 0
           )] - launches_before
           ));
      if (launched_at[tile(0, 0)] - launches_before > 4) begin
        fail("launches at (0,0) while the older circuit holds the only live port",
             "at most 4 (older, younger and two retries)", $sformatf(
             "%0d", launched_at[tile(0, 0)] - launches_before));
      end
      wait_for('{older, younger}, 2 * cfg.b_drain(), "switch_port_retry");
      drain(cfg.b_drain(), "switch_port_retry");
    endtask

    task case_tail_release_complete();
      tb_circuit_packet packet;
      case_setup(0);
      faults.fuse_link_xy(0, 0, 1, 0);
      reset_mesh();
      limit  = cycle + 20 * cfg.b_drain();
      packet = send(tile(0, 0), tile(2, 0), 1'b0, 2);
      wait_for('{packet}, cfg.b_drain(), "tail_release_complete");
      follow_up(tile(0, 0), tile(2, 0), "tail_release_complete");
      drain(cfg.b_drain(), "tail_release_complete");
    endtask

    // A fault beyond the switch router's map breaks the route that its cache holds
    task test_cache_fault();
      tb_circuit_packet first;
      tb_circuit_packet second;
      tb_circuit_packet third;
      tb_circuit_trigger trigger;
      int far_hop = -1;
      int src = tile(0, 1);
      int dst = tile(3, 3);
      route_from_plusargs(2, 128, 6, 64);
      faults.clear();
      faults.fuse_link_xy(1, 1, 2, 1);
      reset_mesh();
      limit = cycle + 10 * cfg.b_drain();

      // Build the circuit once and find its hop farthest from the switch router
      first = send(src, dst, 1'b0, 4);
      wait_for('{first}, cfg.b_drain(), "first circuit");
      if (monitor.data_hops.exists(first.key())) begin
        int hops[$] = monitor.data_hops[first.key()];
        foreach (hops[i]) if (cfg.hops(hops[i] / 4, first.switch_at) >= 2) far_hop = hops[i];
      end
      if (far_hop < 0) begin
        fail("circuit of the first packet", "a recovery hop two or more hops past (1,1)",
             "none seen on the links");
        drain(cfg.b_drain(), "cache_fault");
        return;
      end
      note($sformatf("first circuit crossed %s, which is killed now", monitor.hop_name(far_hop)));

      // Kill that hop with the network idle, then follow the cached route again
      cut_link(far_hop / 4, far_hop % 4, CUT_BOTH);
      wait_link_dead(far_hop / 4, far_hop % 4, 1000);
      wait_cycles(100);
      second = send(src, dst, 1'b0, 4);
      wait_for('{second}, cfg.b_drain(), "after the fault");

      // Kill one more hop of the new circuit while the next probe follows the cache
      third = send(src, dst, 1'b0, 4);
      trigger = arm(-1, third, 0, 1, CUT_BOTH);
      trigger.avoid_sender = first.switch_at;
      wait_for('{third}, 2 * cfg.b_drain(), "fault while the probe follows the cache");
      if (trigger.fired) wait_link_dead(trigger.fired_hop / 4, trigger.fired_hop % 4, 1000);
      wait_cycles(100);
      follow_up(src, dst, "cache_fault");
      drain(cfg.b_drain(), "cache_fault");
    endtask

    // Two probes from opposite ends of column 1 need the last recovery VC of (1,1)>(2,1)
    task test_last_rvc();
      route_from_plusargs(2, 128, 6, 64);
      faults.clear();
      faults.fuse_link_xy(1, 0, 2, 0);
      faults.fuse_link_xy(1, 2, 2, 2);
      faults.fuse_link_xy(1, 3, 2, 3);
      reset_mesh();
      limit = cycle + 40 * cfg.b_drain();
      for (int delay = 0; delay < 16; delay++) begin
        tb_circuit_packet north;
        tb_circuit_packet south;
        north = send(tile(0, 0), tile(3, 0), 1'b0, 1 + delay % 4);
        wait_cycles(delay % 8);
        south = send(tile(0, 3), tile(3, 3), 1'b0, 1 + delay / 4);
        wait_for('{north, south}, 2 * cfg.b_drain(), $sformatf("delay %0d", delay));
      end
      if (monitor.data_hops.size() == 0) fail("circuits", "data on recovery VCs", "none");
      drain(cfg.b_drain(), "last_rvc");
    endtask

    // The detour budget runs out north of the switch router, so the search returns to it
    task test_budget_backtrack();
      tb_circuit_packet packet;
      int switch_router = tile(1, 2);
      int north = hop(1, 2, 1, 1);
      int south = hop(1, 2, 1, 3);
      int first_north = -1;
      int first_south = -1;
      route_from_plusargs(2, 128, 1, 64);
      faults.clear();
      faults.fuse_link_xy(1, 2, 2, 2);
      faults.fuse_link_xy(1, 1, 2, 1);
      faults.fuse_link_xy(1, 0, 2, 0);
      reset_mesh();
      limit  = cycle + 10 * cfg.b_drain();
      packet = send(tile(0, 2), tile(3, 1), 1'b0, 3);
      wait_for('{packet}, 2 * cfg.b_drain(), "budget_backtrack");
      if (monitor.probe_hops.exists(packet.key())) begin
        int hops[$] = monitor.probe_hops[packet.key()];
        foreach (hops[i]) begin
          if (hops[i] == north && first_north < 0) first_north = i;
          if (hops[i] == south && first_south < 0) first_south = i;
        end
      end
      note($sformatf(
           "probe hops %0d, north of (1,2) at %0d, south at %0d, NACKs into (1,2) %0d",
           monitor.probe_hops.exists(
               packet.key()
           ) ? monitor.probe_hops[packet.key()].size() : 0,
           first_north,
           first_south,
           monitor.nack_at.exists(
               north
           ) ? monitor.nack_at[north].size() : 0
           ));
      if (first_north < 0 || first_south < first_north) begin
        fail("search order at the switch router (1,2)",
             "the productive port north first, then south after the budget ran out", $sformatf(
             "north probe %0d, south probe %0d", first_north, first_south));
      end
      follow_up(tile(0, 2), tile(3, 1), "budget_backtrack");
      drain(cfg.b_drain(), "budget_backtrack");
      if (switch_router != packet.switch_at)
        fail("model switch router", "(1,2)", cfg.name(packet.switch_at));
    endtask

    // Design review row 7 on 8 x 8: stuck east of the switch router, a path south exists
    task test_review_row7();
      tb_circuit_packet packets[$];
      int visits = 0;
      route_from_plusargs(1, 128, 1, 64);
      faults.clear();
      faults.fuse_link_xy(3, 3, 4, 3);
      faults.fuse_link_xy(4, 4, 5, 4);
      faults.fuse_link_xy(4, 4, 4, 5);
      faults.fuse_link_xy(4, 3, 5, 3);
      faults.fuse_link_xy(4, 3, 4, 2);
      reset_mesh();
      limit = cycle + 10 * cfg.b_drain();
      for (int n = 0; n < 4; n++) begin
        tb_circuit_packet packet = send(tile(0, 3), tile(5, 6), 1'(n % 2), 1 + 3 * n);
        if (packet.switch_at != tile(3, 3) || packet.expect_outcome != OUT_DELIVER) begin
          fail("model of the row 7 faults", "switch at (3,3) and a delivery", $sformatf(
               "switch at %s, %s", cfg.name(packet.switch_at), packet.expect_outcome.name()));
        end
        wait_for('{packet}, 2 * cfg.b_drain(), "review_row7");
        if (monitor.probe_hops.exists(packet.key())) begin
          int hops[$] = monitor.probe_hops[packet.key()];
          foreach (hops[i]) if (hops[i] == hop(3, 4, 4, 4)) visits++;
        end
      end
      note($sformatf(
           "probes entered (4,4) %0d times, %0d KILL and %0d NACK on the links",
           visits,
           monitor.kills,
           monitor.nacks
           ));
      drain(cfg.b_drain(), "review_row7");
    endtask

    // Class 0 and 1 packets to a fused-off tile and a cut-off tile, idle and under load
    task test_unreachable();
      int dead = tile(2, 2);
      int island = tile(0, 3);
      int sources_list[$];
      route_from_plusargs(2, 128, 6, 64);
      faults.clear();
      faults.fuse_tile_xy(2, 2);
      faults.fuse_link_xy(0, 3, 1, 3);
      faults.fuse_link_xy(0, 3, 0, 2);
      reset_mesh();
      limit = cycle + 30 * cfg.b_decerr();
      sources_list = '{tile(0, 0), tile(3, 0), tile(1, 2), tile(3, 3), tile(2, 1)};

      // One at a time on an idle mesh
      for (int i = 0; i < 3; i++) begin
        for (int j = 0; j < 2; j++) begin
          int target = j == 0 ? dead : island;
          tb_circuit_packet request = send(sources_list[i], target, 1'b0, 1 + i);
          tb_circuit_packet response;
          longint drops;
          wait_for('{request}, cfg.b_decerr(), "DECERR at zero load");
          drops = dropped_events;
          response = send(sources_list[i], target, 1'b1, 2);

          // Keep the next request at zero load by waiting for this drop
          for (int c = 0; c < cfg.b_decerr() && dropped_events == drops; c++) @(posedge bus.clk);
        end
      end
      begin
        tb_circuit_packet request = send(island, tile(1, 1), 1'b0, 1);
        wait_for('{request}, cfg.b_decerr(), "DECERR from the cut-off tile");
      end
      note($sformatf(
           "worst DECERR at zero load %0d cycles, bound %0d", board.decerr_worst, cfg.b_decerr()));
      if (board.decerr_worst > cfg.b_decerr()) begin
        fail("DECERR latency at zero load", $sformatf("at most %0d", cfg.b_decerr()), $sformatf(
             "%0d", board.decerr_worst));
      end
      drain(cfg.b_drain(), "unreachable idle");

      // Again under background load among the connected tiles
      endpoints.delete();
      for (int t = 0; t < int'(cfg.tiles()); t++)
        if (t != dead && t != island) endpoints.push_back(t);
      rate_ppm = 5_000;
      min_length = 1;
      max_length = 8;
      budget = -1;
      generate_on = 1;
      wait_cycles(500);
      foreach (sources_list[i]) begin
        tb_circuit_packet request = send(sources_list[i], i % 2 ? dead : island, 1'b0, 3);
        void'(send(sources_list[i], i % 2 ? island : dead, 1'b1, 1));
        wait_for('{request}, cfg.b_decerr(), "DECERR under load");
      end
      note($sformatf("worst DECERR %0d cycles, bound %0d", board.decerr_worst, cfg.b_decerr()));
      if (board.decerr_worst > cfg.b_decerr()) begin
        fail("DECERR latency under background load", $sformatf("at most %0d", cfg.b_decerr()),
             $sformatf("%0d", board.decerr_worst));
      end
      drain(cfg.b_drain(), "unreachable loaded");
    endtask

    // Detours around a fused-off corner router of a 2 x 2 mesh, beside DECERR traffic to it
    task test_fused_detour();
      int dead = tile(1, 1);
      int src = tile(0, 1);
      int dst = tile(1, 0);
      longint start = cycle;
      tb_circuit_packet packets[$];
      route_from_plusargs(2, 128, 6, 64);
      faults.clear();
      faults.fuse_tile_xy(1, 1);
      reset_mesh();
      limit = cycle + 40 * cfg.b_drain();

      // Send one detour at a time on an idle mesh
      for (int i = 0; i < 4; i++) begin
        tb_circuit_packet packet = send(src, dst, 1'(i % 2), 1 + i);
        wait_for('{packet}, cfg.b_drain(), "detour at zero load");
      end
      note($sformatf("idle detours done at cycle %0d", cycle));
      drain(cfg.b_drain(), "fused_detour idle");

      // Send each detour once the last one of its identity reaches the destination
      board.reuse_handles = 1;
      for (int i = 0; i < 6; i++) begin
        tb_circuit_packet first = send(src, dst, 1'(i % 2), 8);
        tb_circuit_packet second;
        for (int c = 0; c < cfg.b_drain() && first.deliveries == 0; c++) @(posedge bus.clk);
        seq_next[src] = first.seq + 2048;
        second = send(src, dst, 1'(i % 2), 2 + i % 3);
        wait_for('{first, second}, 2 * cfg.b_drain(), "detours of one identity");
      end
      // Send detours of one identity together, on separate VCs of the source
      if (plusarg("parallel", 0) != 0) begin
        for (int i = 0; i < 6; i++) begin
          tb_circuit_packet first = send(src, dst, 1'(i % 2), 3);
          tb_circuit_packet second;
          seq_next[src] = first.seq + 2048;
          second = send(src, dst, 1'(i % 2), 2 + i % 3);
          wait_for('{first, second}, 2 * cfg.b_drain(), "parallel detours of one identity");
        end
      end
      board.reuse_handles = 0;
      note($sformatf("detours of one identity done at cycle %0d", cycle));
      drain(cfg.b_drain(), "fused_detour identity");

      // Send detours and DECERR packets from the same switch router together
      for (int i = 0; i < 6; i++) begin
        packets.push_back(send(src, dst, 1'(i % 2), 2 + i % 3));
        packets.push_back(send(src, dead, 1'(i % 2), 2));
        packets.push_back(send(tile(0, 0), dead, 1'b0, 3));
        packets.push_back(send(dst, dead, 1'b0, 2));
      end
      wait_for(packets, 4 * cfg.b_drain(), "detours beside DECERR traffic");
      note($sformatf("mixed burst done at cycle %0d", cycle));
      drain(cfg.b_drain(), "fused_detour mixed");

      // Repeat under background load among the live tiles
      use_live_endpoints();
      rate_ppm = 20_000;
      min_length = 1;
      max_length = 6;
      budget = -1;
      generate_on = 1;
      packets.delete();
      for (int i = 0; i < 12; i++) begin
        packets.push_back(send(src, dst, 1'(i % 2), 1 + i % 4));
        packets.push_back(send(src, dead, 1'(i % 2), 1 + i % 3));
        wait_cycles(40);
      end
      wait_for(packets, 4 * cfg.b_drain(), "detours under load");
      note($sformatf("loaded detours done at cycle %0d, %0d cycles in all", cycle, cycle - start));
      drain(cfg.b_drain(), "fused_detour loaded");
    endtask

    // Random connected fault sets, random traffic, then the mesh must empty within B_DRAIN
    task test_drain();
      int links = plusarg("links", 3);
      int routers = plusarg("routers", 0);
      int cycles = plusarg("cycles", 3000);
      int tries = 0;
      route_from_plusargs(2, 128, 6, 64);
      do begin
        bit good = 1;
        faults.clear();
        for (int n = 0; n < routers; n++) begin
          faults.tile_dead[rng.range(0, cfg.tiles()-1)] = 1;
        end
        for (int n = 0; n < links; n++) begin
          int t = rng.range(0, cfg.tiles() - 1);
          int m = rng.range(0, 3);
          if (cfg.neighbor(t, m) < 0 || faults.fused[t][m]) n--;
          else faults.fuse_link(t, m);
        end
        for (int a = 0; a < int'(cfg.tiles()) && good; a++) begin
          for (int b = 0; b < int'(cfg.tiles()) && good; b++) begin
            if (faults.tile_dead[a] || faults.tile_dead[b]) continue;
            if (faults.reaches(a, b) != SEARCH_FOUND) good = 0;
          end
        end
        tries++;
        if (good) break;
        if (tries == 200)
          fail("fault draw", "a set that leaves every pair reachable", "none in 200 draws");
      end while (tries < 200);
      reset_mesh();
      note($sformatf("fault set found after %0d draws", tries));
      limit = cycle + cycles + cfg.b_drain() + 5000;
      use_live_endpoints();
      allow_self = 1;
      min_length = 1;
      max_length = 2 * cfg.depth_normal;
      rate_ppm = plusarg("rate_ppm", 8_000);
      budget = -1;
      generate_on = 1;
      for (int c = 0; c < cycles; c++) begin
        if (rng.chance(5_000)) sinks[rng.range(0, cfg.tiles()-1)].hold_until = cycle + 30;
        @(posedge bus.clk);
      end
      note("traffic stops");
      drain(cfg.b_drain(), "drain");
    endtask

    // A link dies before, during and after a worm crosses it
    task test_death_worm();
      int length = 4 * cfg.depth_normal;
      for (int phase = 0; phase < 3; phase++) begin
        tb_circuit_packet worm;
        tb_circuit_packet others[$];
        tb_circuit_trigger trigger;
        string label = phase == 0 ? "before" : phase == 1 ? "during" : "after";
        route_from_plusargs(2, 128, 6, 64);
        faults.clear();
        reset_mesh();
        limit = cycle + 4 * cfg.b_drain();
        if (phase == 0) begin
          cut_link_xy(1, 1, 2, 1, CUT_BOTH);
          wait_link_dead(tile(1, 1), 1, 1000);
          wait_cycles(100);
        end

        // Slow the worm with held credits at its destination
        sinks[tile(3, 1)].hold_until = cycle + 200;
        worm = send(tile(0, 1), tile(3, 1), 1'b0, length);
        if (phase == 1) trigger = arm(hop(1, 1, 2, 1), worm, 5, 0, CUT_ONE);
        if (phase == 2) trigger = arm(hop(1, 1, 2, 1), worm, length - 1, 0, CUT_BOTH);
        for (int n = 0; n < 6; n++) others.push_back(send(tile(0, 0), tile(3, 3), 1'(n % 2), 3));
        wait_for(others, cfg.b_drain(), {label, ": bystanders"});
        wait_for('{worm}, cfg.b_drain(), {label, ": worm"});
        if (phase > 0 && trigger.fired) wait_link_dead(tile(1, 1), 1, 1000);
        wait_cycles(300);

        // The worm is intact unless the link died with part of it on each side
        if (phase != 1 && worm.at_risk) worm.at_risk = 0;
        note($sformatf(
             "%s: worm %0d deliveries, poisoned %0d", label, worm.deliveries, worm.poisoned));
        follow_up(tile(0, 1), tile(3, 1), {"death_worm ", label});
        drain(cfg.b_drain(), {"death_worm ", label});
      end
    endtask

    // A link dies under a committed circuit: one completion at most, never a notice
    task test_death_circuit();
      int length = 4 * cfg.depth_normal;
      for (int round = 0; round < 2; round++) begin
        tb_circuit_packet  packet;
        tb_circuit_trigger trigger;
        route_from_plusargs(round == 0 ? 2 : 0, 128, 6, 64);
        faults.clear();
        faults.fuse_link_xy(1, 1, 2, 1);
        reset_mesh();
        limit = cycle + 4 * cfg.b_drain();
        sinks[tile(3, 1)].hold_until = cycle + 150;
        packet = send(tile(0, 1), tile(3, 1), 1'(round), length);
        trigger = arm(-1, packet, 6, 0, round == 0 ? CUT_BOTH : CORRUPT_BOTH);
        trigger.recovery_only = 1;
        trigger.avoid_sender = tile(1, 1);
        wait_for('{packet}, cfg.b_drain(), "death_circuit");
        if (!trigger.fired)
          fail("circuit hop past the switch router", "the packet crossing it", "no crossing");
        else wait_link_dead(trigger.fired_hop / 4, trigger.fired_hop % 4, 1000);
        wait_cycles(cfg.b_decerr());
        note($sformatf(
             "K %0d class %0d: %0d deliveries, poisoned %0d, %0d notices",
             cfg.route.k_distance,
             round,
             packet.deliveries,
             packet.poisoned,
             packet.notices
             ));
        if (packet.notices != 0)
          fail({packet.describe(), " cut under its circuit"}, "no notice", "a notice");
        follow_up(tile(0, 1), tile(3, 1), "death_circuit");
        drain(cfg.b_drain(), $sformatf("death_circuit round %0d", round));
      end
    endtask

    // A router is cut off while worms cross it in both dimensions
    // The destinations hold their credits, so every VC behind the router is
    // full when its input link dies and gets its poisoned tail only once the
    // destination lets a flit go.
    task test_death_router();
      int length = 4 * cfg.depth_normal;
      int center = tile(1, 1);
      int ends[4][2] = '{
          '{tile(0, 1), tile(3, 1)},
          '{tile(3, 1), tile(0, 1)},
          '{tile(1, 0), tile(1, 3)},
          '{tile(1, 3), tile(1, 0)}
      };
      tb_circuit_packet worms[$];
      int hold = plusarg("hold", 300);
      route_from_plusargs(2, 128, 6, 64);
      faults.clear();
      reset_mesh();
      limit = cycle + 6 * cfg.b_drain();

      // Hold the destinations and start one worm of each class on every path
      foreach (ends[i]) sinks[ends[i][1]].hold_until = cycle + hold;
      for (int c = 0; c < 2; c++) begin
        foreach (ends[i]) worms.push_back(send(ends[i][0], ends[i][1], 1'(c), length));
      end
      wait_cycles(plusarg("cut_after", 80));

      // Cut the four links of the router on their wires
      for (int m = 0; m < 4; m++) cut_link(center, m, CUT_BOTH);
      for (int m = 0; m < 4; m++) wait_link_dead(center, m, 1000);
      wait_for(worms, cfg.b_drain(), "death_router: worms");
      wait_cycles(hold);

      // Check that every worm was closed behind the router
      foreach (worms[i]) begin
        note($sformatf(
             "%s: %0d deliveries, poisoned %0d", worms[i].describe(), worms[i].deliveries,
             worms[i].poisoned));
        if (worms[i].deliveries != 1 || !worms[i].poisoned) begin
          fail({worms[i].describe(), " cut at the router"}, "one poisoned delivery", $sformatf(
               "%0d deliveries, poisoned %0d", worms[i].deliveries, worms[i].poisoned));
        end
      end

      // Send around the dead router
      follow_up(tile(0, 1), tile(3, 1), "death_router");
      follow_up(tile(1, 0), tile(1, 3), "death_router");
      drain(cfg.b_drain(), "death_router");
    endtask

    // Split the latency of switched packets into the steps of their circuits
    function void report_switching();
      longint sum[string];
      longint count = 0;
      longint untraced = 0;
      longint retried = 0;
      longint busy = 0;
      longint launches = 0;
      longint held_top[$];
      longint waits[$];
      longint totals[$];
      string steps[$] = '{
          "to switch router",
          "wait for context",
          "peek and launch",
          "launch to data",
          "launch to COMPLETE",
          "data to tail",
          "COMPLETE to free",
          "total"
      };
      foreach (steps[i]) sum[steps[i]] = 0;
      foreach (board.packets[i]) begin
        tb_circuit_packet packet = board.packets[i];
        longint key = board.ret_key(packet.src, packet.ret());
        tb_circuit_trace::times_t times;
        longint arrive;
        longint data;
        if (packet.switch_at < 0 || packet.tail_out < board.window_start ||
            packet.tail_out >= board.window_end)
          continue;
        if (!tb_circuit_trace::times.exists(
                key
            ) || tb_circuit_trace::times[key].launch < 0 ||
                tb_circuit_trace::times[key].complete < 0) begin
          untraced++;
          continue;
        end
        times  = tb_circuit_trace::times[key];
        arrive = packet.injected;
        if (tb_circuit_trace::arrive.exists(key) && tb_circuit_trace::arrive[key] > arrive) begin
          arrive = tb_circuit_trace::arrive[key];
        end
        data = tb_circuit_trace::recovery.exists(key) ? tb_circuit_trace::recovery[key] :
            times.complete;
        sum["to switch router"] += arrive - packet.injected;
        sum["wait for context"] += times.peek - arrive;
        sum["peek and launch"] += times.launch - times.peek;
        sum["launch to data"] += data - times.launch;
        sum["launch to COMPLETE"] += times.complete - times.launch;
        sum["data to tail"] += packet.tail_out - data;
        sum["COMPLETE to free"] += (times.free >= 0 ? times.free : packet.tail_out) - times.complete;
        sum["total"] += packet.tail_out - packet.injected;
        waits.push_back(times.peek - arrive);
        totals.push_back(packet.tail_out - packet.injected);
        launches += times.launches;
        if (times.retries != 0) retried++;
        if (times.busy_retries != 0) busy++;
        count++;
      end
      note($sformatf(
           "switched packets delivered in the window: %0d traced, %0d not traced", count, untraced
           ));
      foreach (steps[i]) begin
        $display("FIGURE use_case1_step %s: %0.1f cycles", steps[i],
                 count == 0 ? 0.0 : real'(sum[steps[i]]) / real'(count));
      end
      waits.sort();
      totals.sort();
      if (count != 0) begin
        $display("FIGURE use_case1_spread wait for context median %0d p90 %0d max %0d",
                 waits[count/2], waits[count*9/10], waits[count-1]);
        $display("FIGURE use_case1_spread total median %0d p90 %0d max %0d", totals[count/2],
                 totals[count*9/10], totals[count-1]);
      end
      $display("FIGURE use_case1_retries launches %0d retried packets %0d busy %0d of %0d",
               launches, retried, busy, count);
      $display(
          "FIGURE use_case1_refusal probe hops %0d NACK %0d KILL %0d rate %0.1f%%", monitor.probes,
          monitor.nacks, monitor.kills,
          monitor.probes == 0 ? 0.0 : 100.0 * real'(monitor.nacks + monitor.kills) / real'(monitor.probes));

      // Show the hops whose recovery VCs were held most
      for (int h = 0; h < int'(cfg.tiles()) * 4; h++) begin
        if (cfg.neighbor(h / 4, h % 4) >= 0 && monitor.held_sum[h] != 0) held_top.push_back(h);
      end
      held_top.rsort(h) with (monitor.held_sum[h]);
      for (int i = 0; i < held_top.size() && i < 8; i++) begin
        int h = int'(held_top[i]);
        $display("FIGURE use_case1_held hop %s mean %0.2f VCs, a class full %0.1f%%",
                 monitor.hop_name(h), real'(monitor.held_sum[h]) / real'(monitor.held_cycles),
                 100.0 * real'(monitor.held_full[h]) / real'(monitor.held_cycles));
      end
    endfunction

    // Draw dead links from the seed until every pair of tiles reaches the other
    function void draw_dead_links(int count);
      for (int tries = 1; tries <= 200; tries++) begin
        bit good = 1;
        faults.clear();
        for (int n = 0; n < count; n++) begin
          int t = rng.range(0, cfg.tiles() - 1);
          int m = rng.range(1, 2);
          if (cfg.neighbor(t, m) < 0 || faults.fused[t][m]) n--;
          else faults.fuse_link(t, m);
        end
        for (int a = 0; a < int'(cfg.tiles()) && good; a++) begin
          for (int b = 0; b < int'(cfg.tiles()) && good; b++) begin
            if (faults.reaches(a, b) != SEARCH_FOUND) good = 0;
          end
        end
        if (good) begin
          note($sformatf("dead links drawn from the seed after %0d draws:%s", tries, faults.describe()));
          return;
        end
      end
      fail("dead link draw", "a set that leaves every pair reachable", "none in 200 draws");
    endfunction

    // Requests to a fused-off router under use case 1 load, each answered within B_DECERR
    // The router is drawn so that every other pair of tiles still reaches the other.
    task use_case1_unreachable(int load_ppt);
      bit links_fused[MAX_TILES][4];
      int dead = -1;
      int requesters[$];
      tb_circuit_packet requests[$];
      foreach (links_fused[t, m]) links_fused[t][m] = faults.fused[t][m];
      for (int tries = 0; tries < 200 && dead < 0; tries++) begin
        bit good = 1;
        int candidate = rng.range(0, cfg.tiles() - 1);
        faults.tile_dead[candidate] = 1;
        for (int a = 0; a < int'(cfg.tiles()) && good; a++) begin
          for (int b = 0; b < int'(cfg.tiles()) && good; b++) begin
            if (a == candidate || b == candidate) continue;
            if (faults.reaches(a, b) != SEARCH_FOUND) good = 0;
          end
        end
        if (good) dead = candidate;
        else faults.tile_dead[candidate] = 0;
      end
      if (dead < 0) begin
        fail("fused-off router draw", "a router whose loss leaves the other pairs reachable", "none in 200 draws");
        return;
      end
      reset_mesh();
      limit = cycle + 20 * cfg.b_decerr();
      use_live_endpoints();
      allow_self = 0;
      min_length = 4;
      max_length = 4;
      rate_ppm = load_ppt * 1000 / 4;
      budget = -1;
      generate_on = 1;
      wait_cycles(300);

      // Send a request and a response to the dead router from several tiles
      while (requesters.size() < (cfg.tiles() >= 64 ? 8 : 4)) begin
        int t = rng.range(0, cfg.tiles() - 1);
        if (t != dead && !(t inside {requesters})) requesters.push_back(t);
      end
      foreach (requesters[i]) begin
        tb_circuit_packet request = send(requesters[i], dead, 1'b0, 1 + i % 4);
        if (request.expect_outcome != OUT_NOTICE) begin
          fail({"model of ", request.describe()}, "a DECERR notice", request.expect_outcome.name());
        end
        requests.push_back(request);
        void'(send(requesters[i], dead, 1'b1, 2));
        wait_cycles(rng.range(50, 150));
      end
      wait_for(requests, cfg.b_decerr(), "DECERR under use case 1 load");
      generate_on = 0;
      drain(cfg.b_drain(), "unreachable router");
      $display("FIGURE use_case1_decerr router %s fused off, %0d requests, %0d notices, worst %0d cycles, bound %0d",
               cfg.name(dead), requests.size(), board.notices, board.decerr_worst, cfg.b_decerr());
      if (board.notices == 0) begin
        fail("DECERR under use case 1 load", "a notice for every request", "no notice measured");
      end else if (board.decerr_worst > cfg.b_decerr()) begin
        fail("DECERR under use case 1 load", $sformatf("at most %0d cycles", cfg.b_decerr()),
             $sformatf("%0d cycles", board.decerr_worst));
      end
      foreach (faults.fused[t, m]) faults.fused[t][m] = links_fused[t][m];
    endtask

    // Uniform random traffic, fault-free and with six dead links, same seeds
    // With +draw_faults the dead links come from the seed, six on 8 x 8 and
    // two on smaller meshes, and a third phase fuses off one router as well.
    task test_use_case1();
      int warmup = plusarg("warmup", 500);
      int window = plusarg("window", 3000);
      int load_ppt = plusarg("load_ppt", 100);
      bit draw = plusarg("draw_faults", 0) != 0;
      real mean[2];
      longint measured[2];
      longint on_circuits = 0;
      longint probe_launches = 0;
      longint switched = 0;
      longint probe_nacks = 0;
      longint link_nacks = 0;
      route_from_plusargs(2, 128, 6, 64);
      for (int phase = 0; phase < 2; phase++) begin
        faults.clear();
        if (phase == 1 && draw) begin
          draw_dead_links(cfg.mesh_x >= 8 && cfg.mesh_y >= 8 ? 6 : 2);
        end else if (phase == 1 && cfg.mesh_x < 8) begin
          faults.fuse_link_xy(1, 1, 2, 1);
          faults.fuse_link_xy(2, 2, 2, 3);
        end else if (phase == 1) begin
          faults.fuse_link_xy(1, 1, 2, 1);
          faults.fuse_link_xy(3, 2, 3, 3);
          faults.fuse_link_xy(5, 1, 6, 1);
          faults.fuse_link_xy(2, 5, 3, 5);
          faults.fuse_link_xy(5, 4, 5, 5);
          faults.fuse_link_xy(6, 6, 7, 6);
        end
        reset_mesh();
        limit = cycle + warmup + window + 2 * cfg.b_drain();
        rng.reseed(tb_circuit_log::seed);
        use_live_endpoints();
        allow_self = 0;
        min_length = 4;
        max_length = 4;
        rate_ppm = load_ppt * 1000 / 4;
        budget = -1;
        board.window_start = cycle + warmup;
        board.window_end = cycle + warmup + window;
        tb_circuit_trace::clear();
        generate_on = 1;
        while (cycle < board.window_start) @(posedge bus.clk);
        monitor.count_held = 1;
        while (cycle < board.window_end) @(posedge bus.clk);
        monitor.count_held = 0;
        generate_on = 0;
        drain(cfg.b_drain(), phase == 0 ? "fault-free" : "dead links");
        if (phase == 1) report_switching();
        mean[phase] = board.latency_count == 0 ? 0.0 :
            real'(board.latency_sum) / real'(board.latency_count);
        measured[phase] = board.latency_count;

        // Count the packets of the window that arrived on a local recovery VC
        foreach (board.packets[i]) begin
          tb_circuit_packet packet = board.packets[i];
          if (phase == 1 && packet.deliveries != 0 && cfg.is_recovery(packet.eject_vc) &&
              packet.tail_out >= board.window_start && packet.tail_out < board.window_end)
            on_circuits++;
        end
        note($sformatf(
             "%s: mean latency %0.1f cycles over %0d packets",
             phase == 0 ? "fault-free" : "dead links",
             mean[phase],
             board.latency_count
             ));
        if (phase == 1) begin
          foreach (board.packets[i]) if (board.packets[i].switch_at >= 0) switched++;
          probe_launches = launched;
          probe_nacks = nacks;
          link_nacks = monitor.nacks;
        end
      end
      $display("FIGURE use_case1_latency ratio %0.2f, mean %0.1f cycles fault-free and %0.1f with dead links, %0d of %0d packets switched to a circuit, target 2",
               mean[0] == 0.0 ? 0.0 : mean[1] / mean[0], mean[0], mean[1], on_circuits, measured[1]);
      $display("FIGURE use_case1_probes switched %0d launched %0d nack %0d link_nack %0d",
               switched, probe_launches, probe_nacks, link_nacks);
      if (mean[0] == 0.0 || mean[1] / mean[0] > 2.0) begin
        fail("use case 1 latency ratio", "at most 2", $sformatf(
             "%0.2f (%0.1f over %0.1f)", mean[0] == 0.0 ? 0.0 : mean[1] / mean[0], mean[1], mean[0]
             ));
      end
      if (draw) use_case1_unreachable(load_ppt);
    endtask

    // ------------------------------------------------------------ reroute

    // One packet from (0, 1) to (3, 1) with the east link of (1, 1) forced dead at a set cycle
    // The loop counts cycles from the send, and the grants it sees at (1, 1) are
    // those of the cycle that ends. A blocker with QoS set, sent from the local
    // port of (1, 1) just before, keeps the switch busy, so that the packet's
    // head wins its VC and then waits.
    task reroute_case(string label, bit contend, int unsigned length, int kill_at,
                      int expect_switch, output int va_at, output int st_at, output int dead_at);
      int here = tile(1, 1);
      int index = cfg.index_toward(here, tile(2, 1));
      int out_port = index + 1;
      int va_seen = 0;
      tb_circuit_packet packet;
      tb_circuit_packet blocker;

      route_from_plusargs(2, 128, 6, 64);
      faults.clear();
      reset_mesh();
      limit = cycle + 4 * cfg.b_drain();
      if (contend) begin
        blocker = send(here, tile(3, 1), 1'b0, 4 * cfg.depth_normal, 1'b1);
        blocker.at_risk = kill_at >= 0;
        // Let the blocker's credit loop settle, because its kept head at (2, 1)
        // returns its first credits two cycles late
        wait_cycles(14);
      end
      packet = send(tile(0, 1), tile(3, 1), 1'b0, length);
      packet.switch_at = expect_switch;
      va_at = -1;
      st_at = -1;
      dead_at = -1;

      // Follow the grants and kill the link at the set cycle
      for (int n = 0; n < 300; n++) begin
        @(posedge bus.clk);
        if (bus.va_grant[here][out_port] === 1'b1) begin
          if (va_seen == 0) va_at = n;
          va_seen++;
        end
        if (st_at < 0 && bus.st_grant[here][out_port][PORT_WEST] === 1'b1) st_at = n;
        if (dead_at < 0 && bus.fault_map[here].own_dead[index] === 1'b1) dead_at = n;
        if (n == kill_at) begin
          @(negedge bus.clk) bus.soft_link_dead[here][index] = 1'b1;
          faults.kill_link(here, index);
          monitor.stop_checking(here, index);
          if (contend) foreach (sinks[t]) sinks[t].deaths = 1;
        end
      end

      wait_for('{packet}, cfg.b_drain(), label);
      note($sformatf(
           "%s: VC grant at %0d, west switch grant at %0d, map dead at %0d, %0d deliveries%s",
           label,
           va_at,
           st_at,
           dead_at,
           packet.deliveries,
           expect_switch >= 0 ? " by a circuit" : " on the XY path"
           ));
      drain(cfg.b_drain(), label);
    endtask

    // Heads that won a VC toward a port that dies before their first flit leaves
    // A head with no flit sent switches to a circuit at (1, 1) and arrives once,
    // intact and on a recovery VC. At zero load the head wins its VC and the
    // switch together, so the map showing the death in that cycle or the one
    // before must reroute it, and a later death lets the head leave on the
    // link. Under contention the head waits after its VC grant, so every
    // death before its switch grant must reroute it.
    task test_reroute();
      int here = tile(1, 1);
      int va_zero;
      int st_zero;
      int va_busy;
      int st_busy;
      int va_at;
      int st_at;
      int dead_at;
      int lag;

      // Measure both schedules without a fault
      reroute_case("zero load, no fault", 0, 3, -1, -1, va_zero, st_zero, dead_at);
      reroute_case("contention, no fault", 1, 3, -1, -1, va_busy, st_busy, dead_at);
      if (va_zero < 0 || st_zero != va_zero) begin
        fail("zero-load schedule", "VC and switch granted together", $sformatf(
             "VC at %0d, switch at %0d", va_zero, st_zero));
      end
      if (va_busy < 0 || st_busy < va_busy + 4) begin
        fail("contention schedule", "switch granted at least 4 cycles after the VC", $sformatf(
             "VC at %0d, switch at %0d", va_busy, st_busy));
      end

      // Find the lag from the kill to the map
      reroute_case("zero load, late death", 0, 1, va_zero + 8, -1, va_at, st_at, dead_at);
      lag = dead_at - (va_zero + 8);
      note($sformatf("the map shows a forced death %0d loop cycles after the kill", lag));

      // Kill so that the map shows the death at the VC grant plus an offset
      for (int offset = -1; offset <= 1; offset++) begin
        bit circuit = offset <= 0;
        reroute_case($sformatf("zero load, death at VC grant %+0d", offset), 0, circuit ? 3 : 1,
                     va_zero + offset - lag, circuit ? here : -1, va_at, st_at, dead_at);
        if (dead_at != va_zero + offset)
          fail("zero-load death cycle", $sformatf("%0d", va_zero + offset), $sformatf("%0d", dead_at
               ));
      end
      for (int offset = -1; offset <= 2; offset++) begin
        reroute_case($sformatf("contention, death at VC grant %+0d", offset), 1, 3,
                     va_busy + offset - lag, here, va_at, st_at, dead_at);
        if (dead_at != va_busy + offset)
          fail("contention death cycle", $sformatf("%0d", va_busy + offset), $sformatf(
               "%0d", dead_at));
        if (st_at >= 0)
          fail("contention reroute", "no switch grant toward the dead port", $sformatf(
               "a grant at %0d", st_at));
      end
    endtask

    // A notice whose XY port is dead at the switch router goes by a circuit
    // Tile (2, 3) is fused off, so a request from (0, 0) switches at (2, 2),
    // whose west link, the notice's XY port, is dead: fused in the first
    // phase and killed by FAULT_SET in the second. The notice must arrive
    // within the DECERR bound, and a response to the same tile is dropped.
    task test_notice_dead_port();
      int source = tile(0, 0);
      int target = tile(2, 3);
      int here = tile(2, 2);
      int west = cfg.index_toward(here, tile(1, 2));
      for (int phase = 0; phase < 2; phase++) begin
        tb_circuit_packet request;
        tb_circuit_packet response;
        longint launched_before;
        string label = phase == 0 ? "fused notice port" : "notice port killed";
        route_from_plusargs(2, 128, 6, 64);
        faults.clear();
        faults.fuse_tile_xy(2, 3);
        if (phase == 0) faults.fuse_link_xy(2, 2, 1, 2);
        reset_mesh();
        limit = cycle + 10 * cfg.b_decerr();
        if (phase == 1) begin
          bus.soft_link_dead[here][west] = 1'b1;
          faults.kill_link(here, west);
          monitor.stop_checking(here, west);
          wait_link_dead(here, west, 1000);
        end
        for (int length = 1; length <= 3; length += 2) begin
          launched_before = launched_at[here];
          request = send(source, target, 1'b0, length);
          if (request.expect_outcome != OUT_NOTICE) begin
            fail({label, ": model outcome of ", request.describe()}, "a notice",
                 request.expect_outcome.name());
          end
          wait_for('{request}, cfg.b_decerr(), {label, ": DECERR"});
          note($sformatf(
               "%s: %s answered by %0d notice, %0d launches at %s",
               label,
               request.describe(),
               request.notices,
               launched_at[here] - launched_before,
               cfg.name(
                   here
               )
               ));
          // Check for the notice circuit alone
          // The switch router is next to the fused tile, so the request gets
          // its DECERR in the launch step without a probe.
          if (launched_at[here] - launched_before != 1) begin
            fail({label, ": launches at the switch router"},
                 "one, for the notice circuit", $sformatf(
                 "%0d", launched_at[here] - launched_before));
          end
        end
        response = send(source, target, 1'b1, 2);
        note($sformatf(
             "%s: worst DECERR %0d cycles, bound %0d", label, board.decerr_worst, cfg.b_decerr()));
        if (board.decerr_worst > cfg.b_decerr()) begin
          fail({label, ": DECERR latency"}, $sformatf("at most %0d", cfg.b_decerr()), $sformatf(
               "%0d", board.decerr_worst));
        end
        drain(cfg.b_drain(), {"notice_dead_port ", label});
      end
    endtask

    // ------------------------------------------------------------ circuit timing

    // Launch, forward steps and ACK steps of one packet's first attempt, from the link words
    // The launch runs from the packet's head on the link into the switch router
    // (or on its inject port) to the first probe, a forward step from the probe
    // on one hop to the same probe on the next hop, and an ACK step from an ACK
    // on one hop to the ACK that the upstream router passes on.
    function void circuit_steps(tb_circuit_packet packet, int at, output longint launch,
                                ref longint forward[$], ref longint acks[$], output int hops);
      longint head_at = packet.src == at ? packet.injected : -1;
      longint first_probe = -1;
      logic [SWITCH_CONTEXT_W-1:0] launch_context = '0;
      logic [LAUNCH_SEQ_W-1:0] launch_seq = '0;
      int path[$];
      longint path_at[$];
      logic [VC_W-1:0] path_vc[$];
      logic path_tag[$];
      longint ack_at[int][$];
      int ack_info[int][$];
      launch = -1;
      forward.delete();
      acks.delete();

      // Find the head into the switch router and the hops of the first attempt
      foreach (monitor.words[i]) begin
        tb_circuit_monitor::word_event_t word = monitor.words[i];
        head_t head = word.head;
        probe_head_t probe = probe_head_t'(word.head);
        if (!word.ctl.has_flit || !(word.ctl.sb.kind inside {FLIT_HEAD, FLIT_SINGLE})) continue;
        if (head.ptype == PKT_DATA && first_probe < 0 && !cfg.is_recovery(word.ctl.sb.vc) &&
            cfg.neighbor(word.hop / 4, word.hop % 4) == at && head.src == packet.src_coord &&
            head.dst == packet.dst_coord && head.ret == packet.ret()) begin
          head_at = word.cycle;
        end
        if (head.ptype != PKT_PROBE || probe.switch_tile != cfg.coord(at) ||
            probe.dst != packet.dst_coord || word.cycle < packet.injected)
          continue;
        if (first_probe < 0) begin
          first_probe = word.cycle;
          launch_context = probe.switch_context;
          launch_seq = probe.launch_seq;
        end
        if (probe.switch_context != launch_context || probe.launch_seq != launch_seq) continue;
        path.push_back(word.hop);
        path_at.push_back(word.cycle);
        path_vc.push_back(word.ctl.sb.vc);
        path_tag.push_back(probe.tag);
      end
      hops = path.size();
      if (head_at >= 0 && first_probe >= 0) launch = first_probe - head_at;

      // Step the probe from hop to hop, skipping any backtrack
      for (int j = 1; j < path.size(); j++) begin
        if (cfg.neighbor(path[j-1] / 4, path[j-1] % 4) == path[j] / 4) begin
          forward.push_back(path_at[j] - path_at[j-1]);
        end
      end

      // Sort the ACKs by the hop of the attempt they name
      foreach (monitor.words[i]) begin
        tb_circuit_monitor::word_event_t word = monitor.words[i];
        int named;
        if (word.ctl.circ.op != CIRC_ACK) continue;
        named = cfg.neighbor(word.hop / 4, word.hop % 4) * 4 + opposite(word.hop % 4);
        foreach (path[j]) begin
          if (path[j] == named && path_vc[j] == word.ctl.circ.vc && path_tag[j] == word.ctl.circ.tag &&
              word.cycle >= path_at[j]) begin
            ack_at[j].push_back(word.cycle);
            ack_info[j].push_back(int'(word.ctl.circ.info));
            break;
          end
        end
      end

      // Pair each ACK(d) with the ACK(d - 1) passed on upstream
      for (int j = 1; j < path.size(); j++) begin
        longint down_at[$];
        int down_info[$];
        longint up_at[$];
        int up_info[$];
        bit used[$];
        if (!ack_at.exists(j) || !ack_at.exists(j - 1)) continue;
        down_at = ack_at[j];
        down_info = ack_info[j];
        up_at = ack_at[j-1];
        up_info = ack_info[j-1];
        foreach (up_at[n]) used.push_back(0);
        foreach (down_at[m]) begin
          if (down_info[m] == 0) continue;
          foreach (up_at[n]) begin
            if (used[n] || up_info[n] != down_info[m] - 1 || up_at[n] < down_at[m]) continue;
            used[n] = 1;
            acks.push_back(up_at[n] - down_at[m]);
            break;
          end
        end
      end
    endfunction

    // Fail on a circuit timing figure that the specification has not set yet
    function void check_timing_limit(string figure, int unsigned limit, longint worst, int measured);
      if (limit == 0) begin
        fail({figure, " limit"}, "the figure of Probe unit, Circuit timing, in the testbench package",
             "0, the figure is not set");
      end else if (measured == 0) begin
        fail({figure, " measurement"}, "at least one step measured", "none");
      end else if (worst > longint'(limit)) begin
        fail(figure, $sformatf("at most %0d cycles", limit), $sformatf("%0d cycles", worst));
      end
    endfunction

    // One packet at a time across one dead link at K = 0 to 4, timed at the link ports
    // Link (1,1)-(2,1) gives circuits of 3 and 4 hops from (1,1), and link
    // (1,0)-(2,0) circuits of 4 and 5 hops from (1,0), so that ACKs are passed
    // on at every K from 1 to 4. A circuit of no more hops than K has no ACK.
    task test_probe_timing();
      int sources[2] = '{tile(0, 1), tile(0, 0)};
      int switches[2] = '{tile(1, 1), tile(1, 0)};
      int targets[2][$] = '{'{tile(2, 1), tile(3, 0), tile(3, 1), tile(3, 3)}, '{tile(3, 2), tile(3, 3)}};
      longint worst_launch = 0;
      longint worst_forward = 0;
      longint worst_ack = 0;
      int launches = 0;
      int forwards = 0;
      int ack_count = 0;
      for (int k = 0; k <= 4; k++) begin
        longint k_launch = 0;
        longint k_forward = 0;
        longint k_ack = 0;
        for (int set = 0; set < 2; set++) begin
          int at = switches[set];
          int list[$] = targets[set];
          route_from_plusargs(k, 128, 6, 64);
          cfg.route.k_distance = 3'(k);
          faults.clear();
          if (set == 0) faults.fuse_link_xy(1, 1, 2, 1);
          else faults.fuse_link_xy(1, 0, 2, 0);
          reset_mesh();
          limit = cycle + 40_000;
          monitor.log_words = 1;

          // Send each packet alone and time its circuit, the classes in turn
          foreach (list[d]) begin
            int c = (d + k) % 2;
            tb_circuit_packet packet;
            longint launch;
            longint forward[$];
            longint acks[$];
            int hops;
            string steps = "";
            monitor.words.delete();
            packet = send(sources[set], list[d], 1'(c), 4);
            if (packet.switch_at != at) begin
              fail({"model of ", packet.describe()}, $sformatf("switch router %s", cfg.name(at)),
                   cfg.name(packet.switch_at));
            end
            wait_for('{packet}, 3000, "probe timing");
            wait_cycles(60);
            circuit_steps(packet, at, launch, forward, acks, hops);
            foreach (forward[i]) steps = {steps, $sformatf(" %0d", forward[i])};
            steps = {steps, ", ACK steps"};
            foreach (acks[i]) steps = {steps, $sformatf(" %0d", acks[i])};
            $display("FIGURE probe_timing K %0d %s: %0d hops, launch %0d, forward steps%s", k,
                     packet.describe(), hops, launch, steps);
            if (launch < 0) begin
              fail({packet.describe(), " launch"}, "a head into the switch router and a probe out of it",
                   "not both on the links");
            end else begin
              launches++;
              if (launch > k_launch) k_launch = launch;
            end
            if (hops < 3) fail({packet.describe(), " circuit"}, "at least 3 hops", $sformatf("%0d", hops));
            foreach (forward[i]) if (forward[i] > k_forward) k_forward = forward[i];
            foreach (acks[i]) if (acks[i] > k_ack) k_ack = acks[i];
            forwards += forward.size();
            ack_count += acks.size();
            if (k != 0 && hops > k && acks.size() == 0) begin
              fail($sformatf("K %0d %s ACK steps", k, packet.describe()), "ACKs passed upstream", "none");
            end
          end
          monitor.log_words = 0;
          drain(cfg.b_drain(), $sformatf("probe timing K %0d", k));
        end
        $display("FIGURE probe_timing K %0d worst launch %0d forward step %0d ACK step %0d cycles", k, k_launch,
                 k_forward, k_ack);
        if (k_launch > worst_launch) worst_launch = k_launch;
        if (k_forward > worst_forward) worst_forward = k_forward;
        if (k_ack > worst_ack) worst_ack = k_ack;
      end

      // Check the worst of each against the specification
      $display("FIGURE probe_timing worst launch %0d (limit %0d), forward step %0d (limit %0d), ACK step %0d (limit %0d) cycles",
               worst_launch, PROBE_LAUNCH_MAX, worst_forward, PROBE_FORWARD_HOP_MAX, worst_ack, ACK_HOP_MAX);
      check_timing_limit("probe launch", PROBE_LAUNCH_MAX, worst_launch, launches);
      check_timing_limit("probe forward step", PROBE_FORWARD_HOP_MAX, worst_forward, forwards);
      check_timing_limit("ACK step", ACK_HOP_MAX, worst_ack, ack_count);
    endtask

    // Cycle of a packet's head leaving a router on a link, or of its first probe there, or -1
    function longint leaves(tb_circuit_packet packet, int at, bit switching);
      foreach (monitor.words[i]) begin
        tb_circuit_monitor::word_event_t word = monitor.words[i];
        head_t head = word.head;
        probe_head_t probe = probe_head_t'(word.head);
        if (word.hop / 4 != at || word.cycle < packet.injected || !word.ctl.has_flit ||
            !(word.ctl.sb.kind inside {FLIT_HEAD, FLIT_SINGLE}))
          continue;
        if (switching && head.ptype == PKT_PROBE && probe.switch_tile == cfg.coord(at) &&
            probe.dst == packet.dst_coord)
          return word.cycle;
        if (!switching && head.ptype == PKT_DATA && head.src == packet.src_coord && head.dst == packet.dst_coord &&
            head.ret == packet.ret())
          return word.cycle;
      end
      return -1;
    endfunction

    // Packets in one normal VC behind switching packets, at zero load and light load
    // The run sends from the local port of (1, 1), whose east link is dead, on
    // one VC of class 0: a switching packet, two that leave by live ports, a
    // second switching packet to another tile and one more that leaves by a
    // live port. Each packet's wait is the cycle its head leaves (its first
    // probe for a switching packet) less the cycle it would leave if the
    // packets ahead moved at one flit per cycle, less its own transit alone.
    task test_read_on();
      int at = tile(1, 1);
      int k = plusarg("k", 2);
      int targets[5] = '{tile(3, 1), tile(1, 3), tile(0, 1), tile(3, 0), tile(1, 0)};
      int lengths[5] = '{4, 2, 4, 3, 2};
      bit switching[5] = '{1, 0, 0, 1, 0};
      longint alone[5];
      longint worst = 0;
      if (lengths[0] > cfg.depth_normal || lengths[3] > cfg.depth_normal) begin
        fail("read-on setup", $sformatf("switching packets of at most %0d flits", cfg.depth_normal), "longer");
      end

      // Time each packet alone
      for (int i = 0; i < 5; i++) begin
        tb_circuit_packet packet;
        route_from_plusargs(k, 128, 6, 64);
        faults.clear();
        faults.fuse_link_xy(1, 1, 2, 1);
        reset_mesh();
        limit = cycle + 200_000;
        sources[at].one_vc = 1;
        monitor.log_words = 1;
        packet = send(at, targets[i], 1'b0, lengths[i]);
        if ((packet.switch_at == at) != switching[i]) begin
          fail({"model of ", packet.describe()}, switching[i] ? "a switch at (1,1)" : "a live XY path",
               cfg.name(packet.switch_at));
        end
        wait_for('{packet}, 3000, "read-on, packet alone");
        alone[i] = leaves(packet, at, switching[i]) - packet.injected;
        $display("FIGURE read_on alone %s: leaves %0d cycles after its head was injected", packet.describe(), alone[i]);
        drain(cfg.b_drain(), "read-on, packet alone");
      end

      // Send the sequence in one VC at zero load, then under light load
      for (int phase = 0; phase < 2; phase++) begin
        tb_circuit_packet packets[$];
        string label = phase == 0 ? "zero load" : "light load";
        longint ahead = 0;
        longint bound = 0;
        reset_mesh();
        limit = cycle + 200_000;
        sources[at].one_vc = 1;
        monitor.log_words = 1;
        if (phase == 1) begin
          // Keep the other traffic off row 1, so that no other packet switches at (1, 1)
          endpoints.delete();
          for (int t = 0; t < int'(cfg.tiles()); t++) if (t / int'(cfg.mesh_x) != 1) endpoints.push_back(t);
          allow_self = 0;
          min_length = 4;
          max_length = 4;
          rate_ppm = plusarg("light_ppm", 12_500);
          budget = -1;
          generate_on = 1;
          wait_cycles(300);
        end
        for (int i = 0; i < 5; i++) packets.push_back(send(at, targets[i], 1'b0, lengths[i]));
        wait_for(packets, 20_000, {"read-on, ", label});
        for (int i = 0; i < 5; i++) begin
          longint left = leaves(packets[i], at, switching[i]);
          longint waited = left - (packets[0].injected + ahead) - alone[i];
          if (i > 0) begin
            $display("FIGURE read_on %s %s: waits %0d cycles, bound %0d", label, packets[i].describe(),
                     waited, bound);
            if (left < 0) begin
              fail($sformatf("read-on %s: %s", label, packets[i].describe()), "its head or probe on a link",
                   "none");
            end else if (waited > bound) begin
              tb_circuit_log::fail($sformatf("read-on %s: %s behind a switching packet (cycle %0d)", label,
                                   packets[i].describe(), left), $sformatf("a wait of at most %0d cycles", bound),
                                   $sformatf("%0d cycles", waited));
            end
            if (waited > worst) worst = waited;
          end
          ahead += lengths[i];
          if (switching[i]) bound += read_on_bound(k, lengths[i]);
        end
        drain(cfg.b_drain(), {"read-on, ", label});
      end
      sources[at].one_vc = 0;
      $display("FIGURE read_on worst wait %0d cycles at K %0d, launch limit %0d, forward step limit %0d, ACK step limit %0d",
               worst, k, PROBE_LAUNCH_MAX, PROBE_FORWARD_HOP_MAX, ACK_HOP_MAX);
      if (PROBE_LAUNCH_MAX == 0 || PROBE_FORWARD_HOP_MAX == 0 || ACK_HOP_MAX == 0) begin
        fail("read-on bound", "the figures of Probe unit, Circuit timing, in the testbench package",
             "a figure of 0, not set");
      end
    endtask
  endclass
endpackage
