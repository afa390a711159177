// Tests of cut-off tiles and groups under load

  // Requests across a cut must end with DECERR from an error notice within the
  // DECERR bound, and every transaction between connected tiles with OKAY.
  // Links are cut on their wires or forced dead inside a router, never through
  // FAULT_SET.
  class top_cut_tests extends top_tests;
    localparam int unsigned SETTLE_CYCLES = 200;

    // The shorter probe budgets of the stale neighbor test bring the DECERR
    // bound to 992 cycles on 4 x 4, so transactions cut by the deaths time out
    // after 2,000 cycles instead of 4,096.
    localparam int unsigned STALE_TIMEOUT = 2000;

    int unsigned seed;
    axi_txn      crossing[$];
    int          crossing_running;
    int          decerrs[NT];
    longint      worst_decerr;

    function new(top_env env);
      super.new(env);
      seed = $get_initial_random_seed();
    endfunction

    virtual task automatic other_test(string test);
      case (test)
        "uc1_group_cut": group_cut();
        "stale_neighbor": stale_neighbor();
        "decerr_afar": decerr_afar();
        default: super.other_test(test);
      endcase
    endtask

    // One failed check as a case line: test, seed, cycle, expected and seen
    function void report_case(longint cycle, string what, string expected, string seen);
      env.fail($sformatf("CASE test top_%s seed %0d cycle %0d: %s; expected %s; seen %s", name, seed, cycle, what,
                         expected, seen));
    endfunction

    // Tiles of a block, row by row
    function void block(int x0, int y0, int width, int height, ref int group[$]);
      group.delete();
      for (int y = y0; y < y0 + height; y++) begin
        for (int x = x0; x < x0 + width; x++) group.push_back(tile_of(x, y));
      end
    endfunction

    // The group and the other tiles are each connected, and no live path joins them
    function bit split_in_two(int group[$]);
      int outside = -1;
      for (int t = 0; t < NT; t++) begin
        if (env.model.tile_dead[t]) continue;
        if (t inside {group}) begin
          if (!env.model.connected(group[0], t)) return 0;
        end else if (outside < 0) begin
          outside = t;
        end else if (!env.model.connected(outside, t)) begin
          return 0;
        end
      end
      return outside >= 0 && !env.model.connected(group[0], outside);
    endfunction

    // Links between the group and the other tiles, by group tile and direction
    function void boundary(int group[$], ref int tiles[$], ref int directions[$]);
      foreach (group[i]) begin
        for (int d = 0; d < 4; d++) begin
          int there = env.model.neighbor_of(group[i], d);
          if (there < 0 || there inside {group}) continue;
          tiles.push_back(group[i]);
          directions.push_back(d);
        end
      end
    endfunction

    function string link_names(int tiles[$], int directions[$]);
      string text = "";
      foreach (tiles[i]) text = {text, $sformatf(" %0d-%0d", tiles[i], env.model.neighbor_of(tiles[i], directions[i]))};
      return text;
    endfunction

    function string tile_names(int tiles[$]);
      string text = "";
      foreach (tiles[i]) text = {text, $sformatf(" %0d", tiles[i])};
      return text;
    endfunction

    // Cut links on their wires ahead of the load, so no transaction is in flight across them
    task automatic cut_before_load(int tiles[$], int directions[$], string what);
      foreach (tiles[i]) env.cut_link(tiles[i], directions[i]);
      env.note($sformatf("%s cut on their wires:%s", what, link_names(tiles, directions)));
      settle_deaths();
    endtask

    // Let the cut links die at both ends, then check OWN_DEAD of every fault map
    task automatic settle_deaths();
      env.wait_mesh(SETTLE_CYCLES);
      fork
        begin
          for (int t = 0; t < NT; t++) begin
            fork
              automatic int tile = t;
              begin
                bit [3:0] own_dead;
                for (int d = 0; d < 4; d++) own_dead[d] = !env.model.link_live(tile, d);
                check_field(tile, REG_FAULT_MAP, 32'h00F0_0000, 32'(own_dead) << 20, "FAULT_MAP.OWN_DEAD");
              end
            join_none
          end
          wait fork;
        end
      join
      env.note($sformatf("every fault map shows its own dead links, faults now:%s", env.model.describe_faults()));
    endtask

    // Force one router's side of a link dead under load
    // The other side dies by its heartbeat. Transactions in flight toward the
    // link, and those accepted within 1,000 cycles, may be cut, as in kill_links.
    task automatic kill_side(int tile, int direction, string what);
      longint at = tb_clock::mesh_cycle + 4;
      router_watch::arm(tile, direction, at);
      env.model.set_link(tile, direction, 1, 1);
      env.scoreboard.mark_cut_outstanding();
      foreach (env.masters[t]) begin
        foreach (env.masters[t].aw_queue[i]) env.scoreboard.mark_cut(env.masters[t].aw_queue[i]);
        foreach (env.masters[t].ar_queue[i]) env.scoreboard.mark_cut(env.masters[t].ar_queue[i]);
        if (env.masters[t].aw_current != null) env.scoreboard.mark_cut(env.masters[t].aw_current);
        if (env.masters[t].ar_current != null) env.scoreboard.mark_cut(env.masters[t].ar_current);
      end
      env.scoreboard.cut_until = at + 1000;
      env.wait_mesh(8);
      env.note($sformatf("%s: link %0d-%0d forced dead at tile %0d's side at cycle %0d, %0d transactions may be cut",
                         what, tile, env.model.neighbor_of(tile, direction), tile, router_watch::applied_cycle[tile][direction],
                         env.scoreboard.cut_marked));
    endtask

    // Use case 1 load from every live tile, returning at once
    task automatic start_load(int per_tile, int base);
      for (int t = 0; t < NT; t++) begin
        if (env.model.tile_dead[t]) continue;
        fork
          automatic int source = t;
          env.paced_traffic(source, per_tile, uc1_rate(), base + source, -1, 0);
        join_none
      end
      env.wait_mesh(2);
    endtask

    // Reads and writes from one tile to tiles across a cut, at random gaps
    task automatic crossing_requests(int source, int targets[$], int requests, int gap_min, int gap_max);
      crossing_running++;
      for (int i = 0; i < requests; i++) begin
        env.wait_mesh($urandom_range(gap_min, gap_max));
        void'(send_crossing(source, targets[$urandom_range(0, targets.size() - 1)], i % 2 == 1));
      end
      crossing_running--;
    endtask

    function axi_txn send_crossing(int source, int target, bit write);
      axi_txn txn = env.make_quick(source, target, AREA_DATA, write, 4);
      txn.decerr_required = 1;
      crossing.push_back(txn);
      env.send(txn);
      if (!txn.unreachable) env.fail($sformatf("tile %0d is reachable from tile %0d in the model", target, source));
      fork
        watch_crossing(txn);
      join_none
      return txn;
    endfunction

    // Print the outcome of one request across a cut as soon as it completes
    task automatic watch_crossing(axi_txn txn);
      longint sent;
      longint network;
      wait (txn.done || txn.abandoned);
      network = notice_time(txn, sent);
      env.note($sformatf("%s from tile %0d to tile %0d ended with %s, notice %0d mesh cycles NI to NI, %0d at the ports",
                         txn.write ? "write" : "read", txn.source, txn.target,
                         txn.got_resp.size() == 0 ? "nothing" : resp_name(txn.got_resp[0]), network,
                         (txn.write ? txn.response_cycle : txn.first_beat_cycle) - txn.accept_cycle));
    endtask

    task automatic wait_crossing();
      while (crossing_running != 0) env.wait_mesh(16);
    endtask

    // Cycles from a request head on its source's inject to its error notice on the source's eject, plus 2, or -1
    // The nth request of one kind between two tiles is the nth such head on
    // inject from the handshake of the first of them on, and the notice
    // carries that head's return handle. Heads of the load that went to the
    // tile before it was cut off come earlier and are skipped.
    function longint notice_time(axi_txn txn, output longint sent);
      lnc_pkg::msg_e msg = txn.write ? lnc_pkg::MSG_WRITE_REQ : lnc_pkg::MSG_READ_REQ;
      int nth = 0;
      int seen = 0;
      longint start = txn.accept_cycle;
      lnc_pkg::head_t request;
      sent = -1;

      // Count the earlier requests of this kind between the same tiles
      foreach (crossing[i]) begin
        if (crossing[i] == txn) break;
        if (crossing[i].source == txn.source && crossing[i].target == txn.target && crossing[i].write == txn.write) begin
          if (nth == 0) start = crossing[i].accept_cycle;
          nth++;
        end
      end

      // Find the request head, then its notice
      for (int i = 0; i < head_probe::head[0][txn.source].size(); i++) begin
        lnc_pkg::head_t fields = lnc_pkg::head_t'(head_probe::head[0][txn.source][i]);
        if (head_probe::cycle[0][txn.source][i] < start) continue;
        if (fields.ptype != lnc_pkg::PKT_DATA || fields.dst != tile_field(txn.target) || fields.msg != msg) continue;
        if (seen++ == nth) begin
          request = fields;
          sent = head_probe::cycle[0][txn.source][i];
          break;
        end
      end
      if (sent < 0) return -1;
      for (int i = 0; i < head_probe::head[1][txn.source].size(); i++) begin
        lnc_pkg::head_t fields = lnc_pkg::head_t'(head_probe::head[1][txn.source][i]);
        if (fields.ptype == lnc_pkg::PKT_NOTICE && fields.ret == request.ret &&
            head_probe::cycle[1][txn.source][i] >= sent)
          return head_probe::cycle[1][txn.source][i] - sent + 2;
      end
      return -1;
    endfunction

    // Check one request across a cut: DECERR on every beat, its notice within the bound
    function longint check_one(axi_txn txn, longint bound);
      longint sent;
      longint network = notice_time(txn, sent);
      longint port = (txn.write ? txn.response_cycle : txn.first_beat_cycle) - txn.accept_cycle;
      int switch_tile = env.model.switch_router(txn.source, txn.target);
      string what = $sformatf("%s from tile %0d to tile %0d, switch router %0d at %0d hops from it, request head at cycle %0d",
                              txn.write ? "write" : "read", txn.source, txn.target, switch_tile,
                              env.model.distance(switch_tile, txn.target), sent);
      bit decerr = txn.done && txn.got_resp.size() != 0;
      foreach (txn.got_resp[b]) if (txn.got_resp[b] != DECERR) decerr = 0;
      if (!decerr) begin
        report_case(txn.done ? txn.response_cycle : tb_clock::mesh_cycle, what,
                    $sformatf("DECERR within %0d mesh cycles", bound),
                    txn.done ? $sformatf("%s after %0d mesh cycles at the ports", resp_name(txn.got_resp[0]), port) :
                               "no response");
        return -1;
      end
      decerrs[txn.source]++;
      if (network < 0) begin
        report_case(txn.response_cycle, what, "an error notice at the source's local port",
                    "DECERR with no notice");
        return -1;
      end
      if (network > worst_decerr) worst_decerr = network;
      if (network > bound) begin
        report_case(sent + network - 2, what, $sformatf("the notice within %0d mesh cycles", bound),
                    $sformatf("the notice after %0d mesh cycles NI to NI", network));
      end
      return network;
    endfunction

    // Check every request across the cut and print the worst DECERR time
    function void check_crossing(string what, longint bound);
      int good = 0;
      worst_decerr = 0;
      foreach (crossing[i]) if (check_one(crossing[i], bound) >= 0) good++;
      env.note($sformatf("%s: %0d of %0d requests ended with DECERR and a notice, worst DECERR %0d mesh cycles NI to NI, DECERR bound %0d",
                         what, good, crossing.size(), worst_decerr, bound));
    endfunction

    // One DECERR per request at its initiator, and a SLVERR and a timeout only for each timed-out transaction
    task automatic check_counters();
      bit [31:0] counts[NT][8];
      int timed_out[NT];
      foreach (timed_out[t]) timed_out[t] = 0;
      foreach (env.scoreboard.by_key[key]) begin
        axi_txn txn = env.scoreboard.by_key[key];
        if (txn.done && txn.got_resp.size() != 0 && txn.got_resp[0] == SLVERR) timed_out[txn.source]++;
      end
      env.read_counters(counts);
      env.print_counters(counts);
      for (int t = 0; t < NT; t++) begin
        if (counts[t][5] != decerrs[t])
          env.fail($sformatf("tile %0d CNT_DECERR reads %0d, expected %0d", t, counts[t][5], decerrs[t]));
        if (counts[t][6] != timed_out[t])
          env.fail($sformatf("tile %0d CNT_SLVERR reads %0d, expected %0d", t, counts[t][6], timed_out[t]));
        if (counts[t][7] != timed_out[t])
          env.fail($sformatf("tile %0d CNT_TIMEOUT reads %0d, expected %0d", t, counts[t][7], timed_out[t]));
      end
    endtask

    // Largest use of the recovery VCs of one link direction and class by the circuits of the load
    // Every live tile sends rate transactions per cycle to its connected tiles,
    // each a request and a response. A packet whose XY path meets a dead link
    // switches there, and its circuit is spread evenly over the shortest live
    // paths. A hop i hops from the switch router on a circuit of n hops, the
    // NI hop included, is held max(6 K + F + 9, 6 (n - i)) cycles, and the use
    // is the offered circuits over C_LINK = NUM_RVC / T_HOLD.
    function real circuit_use(real rate, output string busiest);
      int k = int'(ROUTE_CFG_RESET[K_LSB+:3]);
      real flits = quick_flits() / 2.0;
      real offered[NT*4][2];
      real held[NT*4][2];
      real worst = 0.0;
      foreach (offered[h, c]) begin
        offered[h][c] = 0.0;
        held[h][c] = 0.0;
      end
      for (int source = 0; source < NT; source++) begin
        int targets[$];
        if (env.model.tile_dead[source]) continue;
        for (int t = 0; t < NT; t++) if (env.model.connected(source, t)) targets.push_back(t);
        foreach (targets[i]) begin
          for (int c = 0; c < 2; c++) begin
            int from = c == 0 ? source : targets[i];
            int to = c == 0 ? targets[i] : source;
            int here = from;
            while (here != to) begin
              int d = env.model.xy_direction(here, to);
              if (!env.model.link_live(here, d)) begin
                spread(here, to, c, rate / real'(targets.size()), k, flits, offered, held);
                break;
              end
              here = env.model.neighbor_of(here, d);
            end
          end
        end
      end
      busiest = "no circuit";
      foreach (held[h, c]) begin
        real share_used = held[h][c] / real'(RECOVERY_VCS);
        if (offered[h][c] == 0.0 || share_used <= worst) continue;
        worst = share_used;
        busiest = $sformatf("link %0d to %0d class %0d, %0.4f circuits per cycle, T_HOLD %0.1f, C_LINK %0.4f", h / 4,
                            env.model.neighbor_of(h / 4, h % 4), c, offered[h][c], held[h][c] / offered[h][c],
                            real'(RECOVERY_VCS) * offered[h][c] / held[h][c]);
      end
      return worst;
    endfunction

    // Add one circuit rate over the shortest live paths from its switch router
    function void spread(int from, int to, int c, real rate, int k, real flits, ref real offered[NT*4][2],
                         ref real held[NT*4][2]);
      int depth[NT];
      real ways_from[NT];
      real ways_to[NT];
      int order[$];
      int hops;
      foreach (depth[t]) begin
        depth[t] = -1;
        ways_from[t] = 0.0;
        ways_to[t] = 0.0;
      end

      // Count the shortest paths from the switch router and to the destination
      depth[from] = 0;
      ways_from[from] = 1.0;
      order.push_back(from);
      for (int i = 0; i < order.size(); i++) begin
        for (int d = 0; d < 4; d++) begin
          int there = env.model.neighbor_of(order[i], d);
          if (there < 0 || !env.model.link_live(order[i], d)) continue;
          if (depth[there] < 0) begin
            depth[there] = depth[order[i]] + 1;
            order.push_back(there);
          end
          if (depth[there] == depth[order[i]] + 1) ways_from[there] += ways_from[order[i]];
        end
      end
      if (depth[to] < 0) return;
      hops = depth[to] + 1;
      ways_to[to] = 1.0;
      for (int i = order.size() - 1; i >= 0; i--) begin
        if (order[i] == to || depth[order[i]] >= depth[to]) continue;
        for (int d = 0; d < 4; d++) begin
          int there = env.model.neighbor_of(order[i], d);
          if (there >= 0 && env.model.link_live(order[i], d) && depth[there] == depth[order[i]] + 1)
            ways_to[order[i]] += ways_to[there];
        end
      end

      // Load each hop by its share and its hold time
      foreach (order[i]) begin
        int here = order[i];
        if (ways_to[here] == 0.0 || depth[here] >= depth[to]) continue;
        for (int d = 0; d < 4; d++) begin
          int there = env.model.neighbor_of(here, d);
          real share;
          real hold;
          if (there < 0 || !env.model.link_live(here, d) || depth[there] != depth[here] + 1 || ways_to[there] == 0.0)
            continue;
          share = ways_from[here] * ways_to[there] / ways_to[from];
          hold = 6.0 * real'(hops - depth[here]);
          if (hold < 6.0 * k + flits + 9.0) hold = 6.0 * k + flits + 9.0;
          offered[here*4+d][c] += rate * share;
          held[here*4+d][c] += rate * share * hold;
        end
      end
    endfunction

    function void clear_crossing();
      crossing.delete();
      foreach (decerrs[t]) decerrs[t] = 0;
    endfunction

    // Use case 1 load while a group of live tiles is cut off from the rest
    // On 4 x 4 the group is tiles 2, 3, 6 and 7. On 8 x 8 it is a block of six
    // tiles, and six more links die elsewhere. The links die before the load
    // starts, so every transaction between connected tiles must end with OKAY.
    task automatic group_cut();
      int per_tile = count(NT >= 64 ? 20 : 40);
      int extra_links = NT >= 64 ? 6 : 0;
      int in_sources = NT >= 64 ? 6 : 4;
      int per_source = 4;
      int out_requests = 2;
      int group[$];
      int outside[$];
      int cut_tiles[$];
      int cut_directions[$];
      int extra_tiles[$];
      int extra_directions[$];
      int sources[$];
      longint bound;
      real capacity_use;
      string busiest;

      // Pick the group, and the other dead links so that both sides stay connected
      if (NT >= 64) block(MESH_X - 3, 2, 2, 3, group);
      else block(MESH_X - 2, 0, 2, 2, group);
      boundary(group, cut_tiles, cut_directions);
      foreach (cut_tiles[i]) env.model.set_link(cut_tiles[i], cut_directions[i], 1, 1);
      repeat (200) begin
        extra_tiles.delete();
        extra_directions.delete();
        while (extra_tiles.size() < extra_links) begin
          int t = $urandom_range(0, NT - 1);
          int d = chance(50) ? 1 : 2;
          int there = env.model.neighbor_of(t, d);
          if (there < 0 || t inside {group} || there inside {group} || !env.model.link_live(t, d)) continue;
          env.model.set_link(t, d, 1, 1);
          extra_tiles.push_back(t);
          extra_directions.push_back(d);
        end
        if (split_in_two(group) && env.model.worst_detour() <= 3) break;
        foreach (extra_tiles[i]) env.model.set_link(extra_tiles[i], extra_directions[i], 0, 1);
        extra_tiles.delete();
      end
      if (!split_in_two(group) || extra_tiles.size() != extra_links) begin
        env.fail($sformatf("no %0d dead links keep both sides of the cut connected", extra_links));
        return;
      end
      env.model.clear_kills();
      for (int t = 0; t < NT; t++) if (!(t inside {group})) outside.push_back(t);

      // Cut the links, then start the load
      env.full_speed_ports();
      env.reset_all();
      bound = env.decerr_bound();
      env.note($sformatf("seed %0d, group of tiles%s cut off from the other %0d tiles", seed, tile_names(group),
                         outside.size()));
      cut_before_load(cut_tiles, cut_directions, "links around the group");
      if (extra_links != 0) cut_before_load(extra_tiles, extra_directions, "links elsewhere");

      // Compare the circuits of the load with the recovery VC capacity
      // Above C_LINK a transaction whose path meets a fault may end with SLVERR
      // by the NI timeout, and below it every one must end with OKAY.
      capacity_use = circuit_use(uc1_rate(), busiest);
      env.model.circuit_overload = capacity_use > 1.0;
      $display("FIGURE top_%s circuit use %0.2f of C_LINK at %0.3f flits per tile and cycle, busiest %s", name, capacity_use,
               uc1_rate() * quick_flits(), busiest);
      if (capacity_use > 1.0 && $test$plusargs("inside_capacity")) begin
        report_case(tb_clock::mesh_cycle, "load of a run inside the recovery VC capacity", "a use of C_LINK of at most 1",
                    $sformatf("%0.2f", capacity_use));
      end
      env.note(capacity_use > 1.0 ? "above the capacity: SLVERR only by NI_TIMEOUT around the faults" :
                           "inside the capacity: every transaction between connected tiles OKAY");
      while (sources.size() < in_sources) begin
        int t = outside[$urandom_range(0, outside.size() - 1)];
        if (!(t inside {sources})) sources.push_back(t);
      end
      env.note($sformatf("%0d transactions per tile at %0.4f per mesh cycle; %0d requests each from tiles%s into the group, %0d from each group tile out; DECERR bound %0d, NI_TIMEOUT %0d",
                         per_tile, uc1_rate(), per_source, tile_names(sources), out_requests, bound,
                         env.scoreboard.ni_timeout));
      clear_crossing();
      head_probe::clear();
      head_probe::enabled = 1;
      head_probe::start_measure();
      link_watch::clear_counts();
      start_load(per_tile, $urandom());

      // Send requests across the cut in both directions meanwhile
      foreach (sources[i]) begin
        fork
          automatic int source = sources[i];
          crossing_requests(source, group, per_source, 150, 350);
        join_none
      end
      foreach (group[i]) begin
        fork
          automatic int source = group[i];
          crossing_requests(source, outside, out_requests, 200, 500);
        join_none
      end
      env.wait_mesh(2);
      env.wait_generators();
      wait_crossing();
      env.note($sformatf("use case 1 load offered %0.3f flits per tile and cycle", head_probe::offered_load()));
      env.wait_quiet("load and requests across the cut");
      head_probe::measuring = 0;
      head_probe::enabled = 0;
      env.note($sformatf("connected traffic: %0d packets, mean latency %0.1f, worst %0d mesh cycles NI to NI",
                         head_probe::latency_count, head_probe::mean_latency(), head_probe::latency_worst));
      env.print_probe_traffic("group cut");

      // Check the requests across the cut, then the counters
      check_crossing("requests across the cut", bound);
      check_counters();
      env.note($sformatf("%0d transactions between connected tiles ended with OKAY, %0d with SLVERR by NI_TIMEOUT",
                         env.scoreboard.resp_count[OKAY], env.scoreboard.over_capacity_timeouts));
      env.model.circuit_overload = 0;
    endtask

    // A tile whose links die one at a time under load, the link from its north
    // neighbor first and at that neighbor's side
    // The neighbor learns none of the later deaths, because the tile's
    // fault-state messages can no longer reach it, and requests from the rows
    // above switch at that neighbor.
    task automatic stale_neighbor();
      int target = tile_of(1, MESH_Y - 2);
      int stale = tile_of(1, MESH_Y - 3);
      int per_tile = count(70);
      int order[3] = '{3, 1, 2};
      int sources[$];
      int outside[$];
      int one[$];
      longint bound;

      if (MESH_X < 3 || MESH_Y < 3) $fatal(1, "the stale neighbor test needs at least 3 x 3 tiles");
      env.full_speed_ports();
      env.reset_all();
      short_route_all();
      env.set_ni_timeout(STALE_TIMEOUT);
      bound = env.decerr_bound();
      env.note($sformatf("seed %0d, tile %0d loses its links one by one, first the one from tile %0d at tile %0d's side; %0d transactions per tile at %0.4f per mesh cycle, DECERR bound %0d",
                         seed, target, stale, stale, per_tile, uc1_rate(), bound));
      clear_crossing();
      head_probe::clear();
      head_probe::enabled = 1;
      link_watch::clear_counts();
      start_load(per_tile, $urandom());

      // Kill the links, the stale neighbor's side first
      env.wait_mesh(400);
      kill_side(stale, 2, "first death");
      foreach (order[i]) begin
        env.wait_mesh(250);
        kill_side(target, order[i], $sformatf("death %0d", i + 2));
      end
      if (!env.others_connected(target)) begin
        env.fail($sformatf("the tiles other than %0d are not connected", target));
        return;
      end
      env.wait_mesh(SETTLE_CYCLES);
      print_neighbor_map(stale, 2);

      // Request the cut-off tile from above first, so the first switch router is the stale neighbor
      for (int t = 0; t < NT; t++) if (t != target) outside.push_back(t);
      sources.push_back(tile_of(1, 0));
      sources.push_back(stale);
      while (sources.size() < 6) begin
        int t = outside[$urandom_range(0, outside.size() - 1)];
        if (!(t inside {sources})) sources.push_back(t);
      end
      env.note($sformatf("requests to tile %0d from tiles%s, the first from tile %0d through switch router %0d", target,
                         tile_names(sources), sources[0], env.model.switch_router(sources[0], target)));
      one.push_back(target);
      void'(send_crossing(sources[0], target, 0));
      foreach (sources[i]) begin
        fork
          automatic int source = sources[i];
          crossing_requests(source, one, 3, 100, 300);
        join_none
      end
      fork
        crossing_requests(target, outside, 4, 100, 300);
      join_none
      env.wait_mesh(2);
      env.wait_generators();
      wait_crossing();
      env.wait_quiet("load through the deaths and requests to the cut-off tile");
      head_probe::enabled = 0;
      env.print_probe_traffic("stale neighbor");
      check_crossing($sformatf("requests to and from cut-off tile %0d", target), bound);
      check_own_dead(target);
      print_neighbor_map(stale, 2);
    endtask

    // OWN_DEAD bits of one tile as the model has them
    function bit [31:0] fault_map_own(int t);
      bit [3:0] own_dead;
      for (int d = 0; d < 4; d++) own_dead[d] = !env.model.link_live(t, d);
      return 32'(own_dead) << 20;
    endfunction

    // Print what a router holds of one neighbor's links
    task automatic print_neighbor_map(int t, int port);
      bit [31:0] rdata;
      bit slverr;
      env.reg_access(t, 0, REG_FAULT_MAP, 0, rdata, slverr);
      env.note($sformatf("tile %0d FAULT_MAP %h: own dead %b, links of tile %0d dead %b (model %b)", t, rdata,
                         rdata[23:20], env.model.neighbor_of(t, port), rdata[4*port+:4],
                         neighbor_links(env.model.neighbor_of(t, port))));
    endtask

    function bit [3:0] neighbor_links(int t);
      for (int d = 0; d < 4; d++) neighbor_links[d] = !env.model.link_live(t, d);
    endfunction

    // The cut-off tile and its neighbors show their own dead links
    task automatic check_own_dead(int target);
      bit [31:0] counts[NT][8];
      env.read_counters(counts);
      env.print_counters(counts);
      check_field(target, REG_FAULT_MAP, 32'h00F0_0000, fault_map_own(target), "FAULT_MAP.OWN_DEAD");
      for (int d = 0; d < 4; d++) begin
        int there = env.model.neighbor_of(target, d);
        if (there < 0) continue;
        check_field(there, REG_FAULT_MAP, 32'h00F0_0000, fault_map_own(there), "FAULT_MAP.OWN_DEAD");
      end
    endtask

    // The first request to a cut-off tile switches at a router two or more hops from it, under load
    // A dead link on the requester's XY path makes the switch router a far one,
    // so no router that has seen the tile's deaths decides at the launch. Each
    // round starts from a mesh reset, with no cut-off entry in any reroute cache.
    task automatic decerr_afar();
      int targets[2] = '{tile_of(2, 2), tile_of(1, 1)};
      int link_tiles[2] = '{tile_of(1, 0), tile_of(2, MESH_Y - 1)};
      int link_directions[2] = '{1, 3};
      int first_sources[2] = '{tile_of(0, 0), tile_of(MESH_X - 1, MESH_Y - 1)};
      int per_tile = count(40);
      longint bound;
      longint first_worst = 0;

      if (MESH_X < 4 || MESH_Y < 4) $fatal(1, "the far DECERR test needs at least 4 x 4 tiles");
      env.full_speed_ports();
      env.reset_all();
      for (int round = 0; round < 2; round++) begin
        int target = targets[round];
        int source = first_sources[round];
        int switch_tile;
        int cut_tiles[$];
        int cut_directions[$];
        int outside[$];
        axi_txn first;
        longint first_time;
        longint sent;

        // Plan the cut-off tile and the far dead link
        if (round != 0) env.fresh_mesh();
        for (int d = 0; d < 4; d++) begin
          if (env.model.neighbor_of(target, d) < 0) continue;
          cut_tiles.push_back(target);
          cut_directions.push_back(d);
        end
        cut_tiles.push_back(link_tiles[round]);
        cut_directions.push_back(link_directions[round]);
        foreach (cut_tiles[i]) env.model.set_link(cut_tiles[i], cut_directions[i], 1, 1);
        switch_tile = env.model.switch_router(source, target);
        if (!env.others_connected(target) || env.model.distance(switch_tile, target) < 2) begin
          env.fail($sformatf("round %0d: tile %0d's request to tile %0d switches at tile %0d, %0d hops away", round,
                             source, target, switch_tile, env.model.distance(switch_tile, target)));
          return;
        end
        env.model.clear_kills();
        bound = env.decerr_bound();
        env.note($sformatf("round %0d, seed %0d: tile %0d cut off, first request from tile %0d switches at tile %0d, %0d hops from it; DECERR bound %0d",
                           round, seed, target, source, switch_tile, env.model.distance(switch_tile, target), bound));

        // Cut the links and run the load among the connected tiles
        cut_before_load(cut_tiles, cut_directions, "links of the cut-off tile and the far link");
        clear_crossing();
        head_probe::clear();
        head_probe::enabled = 1;
        link_watch::clear_counts();
        start_load(per_tile, $urandom());

        // Send the first request to the tile once the load runs, then more from other tiles
        env.wait_mesh(400);
        first = send_crossing(source, target, round[0]);
        for (int t = 0; t < NT; t++) if (t != target && t != source) outside.push_back(t);
        env.wait_mesh(100);
        void'(send_crossing(source, target, !round[0]));
        for (int i = 0; i < 4; i++) begin
          env.wait_mesh($urandom_range(50, 150));
          void'(send_crossing(outside[$urandom_range(0, outside.size() - 1)], target, i % 2 == 1));
        end
        env.wait_generators();
        env.wait_quiet($sformatf("round %0d", round));
        head_probe::enabled = 0;
        env.print_probe_traffic($sformatf("round %0d", round));

        // Check the first request on its own, then all of them and the counters
        first_time = notice_time(first, sent);
        env.note($sformatf("round %0d: first request to tile %0d, from switch router %0d, DECERR after %0d mesh cycles NI to NI, bound %0d",
                           round, target, switch_tile, first_time, bound));
        if (first_time > first_worst) first_worst = first_time;
        check_crossing($sformatf("round %0d, requests to cut-off tile %0d", round, target), bound);

        // Every counter counts from 0 after the mesh reset that starts the round
        check_counters();
      end
      env.note($sformatf("first requests from far switch routers: worst DECERR %0d mesh cycles NI to NI, bound %0d",
                         first_worst, bound));
    endtask
  endclass
