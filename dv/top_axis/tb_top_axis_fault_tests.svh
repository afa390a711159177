// Stream top fault and reset tests on 2 x 2

    // Probe TTL 8, backoff limit 0
    localparam bit [31:0] TIGHT_ROUTE_CFG = 32'h0000_2608;

    localparam bit [11:0] REG_STREAM_CFG = 12'h030;

    bit progress_on;

    // Longest packet in flits at this FLIT_W
    function int unsigned longest_packet();
      case (FLIT_W)
        64: return 515;
        128: return 258;
        512: return 38;
        default: return 87;
      endcase
    endfunction

    function int unsigned mesh_drain_bound(bit [31:0] route_cfg);
      return 4 * (MESH_X + MESH_Y - 2) + route_cfg[7:0] * (route_cfg[23:16] + 12) + longest_packet();
    endfunction

    // Report a failed check with the run's seed
    function void fail_case(string what, string expected, string seen);
      env.fail($sformatf("seed %0d: %s: expected %s, seen %s", tb_clock::seed, what, expected, seen));
    endfunction

    // Set the fuses of the tests that need them before the first reset
    function void fault_fuses();
      case (env.name)
        "late_segment": env.fuse_link_dead_h[0] = 1'b1;
        "stale_notice": env.fuse_tile_dead[tile_of(1, 1)] = 1'b1;
        "decerr_burst": begin
          env.fuse_tile_dead[tile_of(1, 0)] = 1'b1;
          env.fuse_tile_dead[tile_of(1, 1)] = 1'b1;
        end
        default: ;
      endcase
    endfunction

    // Print the model's counts every interval until stopped
    task automatic start_progress(longint interval = 5000);
      progress_on = 1;
      fork
        while (progress_on) begin
          env.wait_mesh(interval);
          if (progress_on) env.note(env.scoreboard.summary());
        end
      join_none
    endtask

    // Queue messages on every channel, each to its fixed tile
    function void queue_fixed(int count, int shift, int skip_target, int skip_channel,
                              ref stream_msg queued[$]);
      for (int s = 0; s < NT; s++) begin
        for (int c = 0; c < CHANNELS; c++) begin
          int target = (s + shift + c) % NT;
          if (target == skip_target && c == skip_channel) continue;
          for (int i = 0; i < count; i++)
            queued.push_back(env.send(s, target, c, env.random_length()));
        end
      end
    endfunction

    // Wait until the sources are empty and every message is delivered or may be
    // gone, or until nothing has been delivered for the quiet time
    task automatic settle(longint quiet, longint limit);
      longint deadline = tb_clock::mesh_cycle + limit;
      forever begin
        int waiting = 0;
        int open = 0;
        longint idle;
        for (int t = 0; t < NT; t++) waiting += env.sources[t].waiting();
        foreach (env.scoreboard.all[i]) begin
          stream_msg message = env.scoreboard.all[i];
          if (!message.done && !message.lost && (!message.may_lose || message.position != 0)) open++;
        end
        idle = tb_clock::mesh_cycle - env.scoreboard.last_delivery;
        if (waiting == 0 && env.active_channels == 0 && open == 0 && idle >= 1000) return;
        if (waiting == 0 && env.active_channels == 0 && idle >= quiet) return;
        if (tb_clock::mesh_cycle >= deadline) begin
          fail_case("settle", $sformatf("every message delivered or ended within %0d cycles", limit),
                    $sformatf("%0d messages waiting at sources, %0d open", waiting, open));
          return;
        end
        env.wait_mesh(32);
      end
    endtask

    // Pulse the mesh reset with the tiles up
    task automatic pulse_mesh_reset(int unsigned cycles);
      env.mesh.rst_n = 1'b0;
      env.wait_mesh(cycles);
      @(negedge env.mesh.clk);
      env.mesh.rst_n = 1'b1;
      link_force::forget_all();
    endtask

    // Late segments are skipped and then dropped
    // A fused link sends the segments of some channels around it, where they
    // overtake each other. With STREAM_TIMEOUT far below the drain bound the
    // receivers skip segments that are only late, so messages may lose
    // segments, but a late segment must be dropped when it arrives.
    task automatic late_segment();
      int shift = 1;
      int unsigned timeouts[NT];
      int unsigned skipped_total = 0;
      int unsigned quiet = 4096 + 20 + mesh_drain_bound(ROUTE_CFG_RESET) + 500;
      stream_msg queued[$];
      bit [31:0] skipped;
      bit [31:0] dropped;
      bit [31:0] value;
      if (NT != 4) begin
        fail_case("late_segment", "a 2 x 2 mesh", $sformatf("%0d x %0d", MESH_X, MESH_Y));
        return;
      end
      env.note($sformatf("seed %0d, link from tile 0 to tile 1 fused", tb_clock::seed));

      // Set a short receive timeout on every tile
      for (int t = 0; t < NT; t++) begin
        timeouts[t] = $urandom_range(1, 20);
        env.write_reg(t, REG_STREAM_TIMEOUT, timeouts[t]);
      end
      env.note($sformatf("STREAM_TIMEOUT %0d %0d %0d %0d", timeouts[0], timeouts[1], timeouts[2],
                         timeouts[3]));

      // Send on every channel with TREADY high half the time
      env.shape(20, 50, 25);
      env.scoreboard.lose_any = 1;
      queue_fixed(top_config::messages, shift, -1, -1, queued);
      env.note($sformatf("%0d messages queued", queued.size()));
      start_progress();
      settle(quiet, top_config::watchdog);
      progress_on = 0;

      // Let late segments still in the network arrive
      env.wait_mesh(mesh_drain_bound(ROUTE_CFG_RESET));

      // Check that every skipped segment was dropped on arrival
      for (int t = 0; t < NT; t++) begin
        int unsigned tile_skipped = 0;
        for (int c = 0; c < CHANNELS; c++) begin
          env.read_reg(t, REG_STREAM_SKIPPED + 12'(4 * c), skipped);
          env.read_reg(t, REG_STREAM_DROPPED + 12'(4 * c), dropped);
          tile_skipped += skipped;
          if (skipped != dropped)
            fail_case($sformatf("tile %0d channel %0d", t, c),
                      "STREAM_DROPPED equal to STREAM_SKIPPED, every segment being late and none lost",
                      $sformatf("%0d skipped, %0d dropped", skipped, dropped));
        end
        env.read_reg(t, REG_CNT_TIMEOUT, value);
        if (value != tile_skipped)
          fail_case($sformatf("tile %0d", t), $sformatf("CNT_TIMEOUT %0d", tile_skipped),
                    $sformatf("%0d", value));
        skipped_total += tile_skipped;
      end
      env.note($sformatf("%0d segments skipped, %0d messages marked, %0d lost whole", skipped_total,
                         env.scoreboard.delivered_marked, env.scoreboard.lost_whole));
      if (skipped_total == 0)
        fail_case("late_segment", "segments overtaken and skipped", "no segment skipped on any tile");
    endtask

    // Segments lost across a message boundary
    // A stream from tile 3 to tile 0 runs beside the other channels, and
    // FAULT_SET kills a link under it. A message that lost its end must be
    // ended with the added beat before the next message of the channel.
    task automatic boundary_loss();
      int source = tile_of(1, 1);
      int target = tile_of(0, 0);
      int channel = 3;
      int rounds = 4;
      int exercised = 0;
      void'($value$plusargs("rounds=%d", rounds));
      if (NT != 4) begin
        fail_case("boundary_loss", "a 2 x 2 mesh", $sformatf("%0d x %0d", MESH_X, MESH_Y));
        return;
      end
      env.note($sformatf("seed %0d, %0d rounds", tb_clock::seed, rounds));
      start_progress();
      for (int round = 0; round < rounds; round++) begin
        stream_msg queued[$];
        stream_msg stream[$];
        stream_msg after[$];
        int kill_tile;
        int kill_port;
        int segment_length;
        int done_before;
        int marked = 0;
        int added = 0;
        longint deadline;
        bit timed_out;
        if (round > 0) begin
          pulse_mesh_reset(20);
          env.wait_mesh(40);
        end
        env.note($sformatf("round %0d of %0d", round + 1, rounds));
        env.scoreboard.lose_any = 0;
        for (int t = 0; t < NT; t++) begin
          env.write_reg(t, REG_ROUTE_CFG, TIGHT_ROUTE_CFG);
          env.write_reg(t, REG_NI_TIMEOUT, 300);
        end

        // Shorter segments put more of them on the link when it dies
        segment_length = $urandom_range(1, SEGMENT_FLITS);
        env.write_reg(source, REG_STREAM_CFG, segment_length);
        env.note($sformatf("round %0d: SEGMENT_LEN %0d at tile %0d", round + 1, segment_length,
                           source));

        // Start the background and the stream
        env.shape(20, 70, 25);
        env.sources[source].gap_percent = 0;
        env.sinks[target].ready_percent = 100;
        queue_fixed(top_config::messages, 1, target, channel, queued);
        for (int i = 0; i < 40; i++)
          stream.push_back(env.send(source, target, channel, $urandom_range(8, 30), 10));

        // Kill a link of the stream's route once it flows
        deadline = tb_clock::mesh_cycle + 20000;
        do begin
          env.wait_mesh(16);
          done_before = 0;
          foreach (stream[i]) done_before += stream[i].done;
        end while (done_before < 4 && tb_clock::mesh_cycle < deadline);
        if (done_before < 4) begin
          fail_case("boundary_loss", "the stream flowing before the kill",
                    $sformatf("%0d messages delivered", done_before));
          return;
        end
        env.wait_mesh($urandom_range(0, 300));
        case ($urandom_range(0, 3))
          0: begin kill_tile = tile_of(0, 1); kill_port = NORTH; end
          1: begin kill_tile = tile_of(0, 0); kill_port = SOUTH; end
          2: begin kill_tile = tile_of(1, 1); kill_port = WEST; end
          default: begin kill_tile = tile_of(0, 1); kill_port = EAST; end
        endcase
        env.scoreboard.lose_any = 1;
        env.scoreboard.allow_loss(-1, -1);
        env.write_reg(kill_tile, REG_FAULT_SET, 32'(1 << kill_port));
        env.note($sformatf("FAULT_SET kills port %0d of tile %0d after %0d stream messages",
                           kill_port, kill_tile, done_before));

        // Let every message end
        settle(300 + 20 + 3 * mesh_drain_bound(TIGHT_ROUTE_CFG) + 500, top_config::watchdog);
        foreach (stream[i]) begin
          marked += stream[i].marked;
          added += stream[i].end_added;
        end
        env.note($sformatf("stream: %0d messages marked, %0d ended by an added beat", marked, added));
        if (marked != 0) exercised++;

        // Check that later messages arrive whole
        env.scoreboard.lose_any = 0;
        for (int i = 0; i < 4; i++)
          after.push_back(env.send(source, target, channel, $urandom_range(1, 30), 10));
        env.wait_delivered(after, 20000, timed_out);
        foreach (after[i]) begin
          if (!after[i].done)
            fail_case("boundary_loss", $sformatf("%s delivered after the kill", after[i].describe()),
                      $sformatf("%0d beats delivered", after[i].position));
        end
        settle(2000, 20000);
      end
      progress_on = 0;
      if (exercised == 0)
        fail_case("boundary_loss", "segments of the stream lost with the link",
                  $sformatf("no message marked in %0d rounds", rounds));
    endtask

    // A stale DECERR notice after the channel moves to a reachable tile
    // Tile 3 is fused off. Tile 0 sends single beats to it on one TID and then
    // at once a few messages to tile 1 or 2 on the same TID.
    task automatic stale_notice();
      int source = tile_of(0, 0);
      int dead = tile_of(1, 1);
      int rounds = 4;
      int unsigned move_limit;
      void'($value$plusargs("rounds=%d", rounds));
      if (NT != 4) begin
        fail_case("stale_notice", "a 2 x 2 mesh", $sformatf("%0d x %0d", MESH_X, MESH_Y));
        return;
      end
      env.note($sformatf("seed %0d, tile %0d fused off, %0d rounds", tb_clock::seed, dead, rounds));
      for (int t = 0; t < NT; t++) begin
        if (t == dead) continue;
        env.write_reg(t, REG_ROUTE_CFG, TIGHT_ROUTE_CFG);
        env.write_reg(t, REG_NI_TIMEOUT, 400);
      end
      env.shape(0, 100, 0);
      env.scoreboard.unreachable[dead] = 1;

      // Allow twice the hold of an unreachable channel, a drain bound and the beats
      move_limit = 2 * unreachable_hold_bound(TIGHT_ROUTE_CFG, 400) +
          mesh_drain_bound(TIGHT_ROUTE_CFG) + 1000;
      for (int round = 0; round < rounds; round++) begin
        int channel = $urandom_range(0, CHANNELS - 1);
        int live = $urandom_range(0, 1) ? tile_of(1, 0) : tile_of(0, 1);
        int dead_count = $urandom_range(2, 5);
        int live_count = $urandom_range(3, 7);
        stream_msg moved[$];
        bit [31:0] decerr_before;
        bit [31:0] decerr_after;
        bit [31:0] status;
        bit timed_out;
        env.read_reg(source, REG_CNT_DECERR, decerr_before);
        env.note($sformatf("round %0d: TID %0d, %0d messages to tile %0d, then %0d to tile %0d",
                           round + 1, channel, dead_count, dead, live_count, live));
        for (int i = 0; i < dead_count; i++) void'(env.send(source, dead, channel, 1, 0));
        for (int i = 0; i < live_count; i++)
          moved.push_back(env.send(source, live, channel, $urandom_range(1, 12), 10));
        env.wait_delivered(moved, move_limit, timed_out);
        foreach (moved[i]) begin
          if (!moved[i].done)
            fail_case($sformatf("round %0d", round + 1),
                      $sformatf("%s delivered whole", moved[i].describe()),
                      $sformatf("%0d beats delivered, %0d taken", moved[i].position,
                                moved[i].accepted));
        end

        // Let late notices come in, then count
        env.wait_mesh(4 * decerr_bound(TIGHT_ROUTE_CFG) + 1000);
        env.read_reg(source, REG_CNT_DECERR, decerr_after);
        if (decerr_after - decerr_before != dead_count)
          fail_case($sformatf("round %0d", round + 1),
                    $sformatf("CNT_DECERR up by %0d, one per message to tile %0d", dead_count, dead),
                    $sformatf("up by %0d", decerr_after - decerr_before));
        env.stream_status(source, channel, status);
        env.note($sformatf("round %0d: CNT_DECERR up by %0d, STREAM_STATUS%0d %h", round + 1,
                           decerr_after - decerr_before, channel, status));
        if (status[0])
          fail_case($sformatf("round %0d", round + 1),
                    $sformatf("TID %0d not marked unreachable after its move to tile %0d", channel,
                              live), $sformatf("STREAM_STATUS%0d %h", channel, status));
      end
      env.drain(move_limit);
    endtask

    // Tile resets of a sender with a message partly taken
    // The other tiles keep sending, to it as well. Messages between other
    // tiles must arrive whole, the cut message must be ended or lost whole,
    // and the reset tile must send nothing for one drain bound.
    task automatic sender_reset();
      int shift = $urandom_range(1, NT - 1);
      int rounds = 4;
      int unsigned bound = mesh_drain_bound(SHORT_ROUTE_CFG);
      int reset_tile[$];
      longint reset_at[$];
      stream_msg cut[$];
      void'($value$plusargs("rounds=%d", rounds));
      env.note($sformatf("seed %0d, shift %0d, %0d rounds", tb_clock::seed, shift, rounds));
      env.shape(20, 70, 25);
      env.short_bounds(512);
      env.traffic(top_config::messages, shift);
      start_progress();
      for (int round = 0; round < rounds; round++) begin
        int tile = $urandom_range(0, NT - 1);
        int channel = $urandom_range(0, CHANNELS - 1);
        int length = $urandom_range(60, 160);
        int cut_beat = $urandom_range(4, length - 4);
        int hold = $urandom_range(1, 60);
        stream_msg message;
        longint deadline;
        env.wait_mesh($urandom_range(300, 1500));
        message  = env.send(tile, (tile + shift + channel) % NT, channel, length, 10);
        deadline = tb_clock::mesh_cycle + 40000;
        while (message.accepted < cut_beat && tb_clock::mesh_cycle < deadline) env.wait_mesh(1);
        if (message.accepted < cut_beat) begin
          fail_case($sformatf("round %0d", round + 1),
                    $sformatf("%s taken up to beat %0d", message.describe(), cut_beat),
                    $sformatf("%0d beats taken", message.accepted));
          break;
        end

        // Reset the tile for 1 to 60 tile cycles
        env.note($sformatf("round %0d: tile %0d reset for %0d cycles after beat %0d of %s",
                           round + 1, tile, hold, message.accepted, message.describe()));
        reset_tile.push_back(tile);
        reset_at.push_back(tb_clock::mesh_cycle);
        cut.push_back(message);
        env.vifs[tile].rst_n = 1'b0;
        env.scoreboard.allow_loss(tile, -1);
        env.scoreboard.allow_loss(-1, tile);
        repeat (hold) @(posedge env.vifs[tile].clk);
        @(negedge env.vifs[tile].clk);
        env.vifs[tile].rst_n = 1'b1;
        env.wait_mesh(100);
        env.scoreboard.allow_loss(-1, tile);
      end
      while (env.active_channels != 0 && tb_clock::mesh_cycle < top_config::watchdog)
        env.wait_mesh(64);
      env.drain(top_config::watchdog);

      // Give a cut message the time in which its receiver must end it
      settle(512 + 2 * bound + 500, top_config::watchdog);
      progress_on = 0;

      // Check the cut messages and the restart of each reset tile
      foreach (cut[i]) begin
        env.note($sformatf("%s: %0d beats delivered, ended %b, TUSER %b, lost %b", cut[i].describe(),
                           cut[i].position, cut[i].done, cut[i].marked, cut[i].lost));
      end
      foreach (env.scoreboard.all[i]) begin
        stream_msg message = env.scoreboard.all[i];
        longint last_reset = -1;
        if (message.first_delivery < 0) continue;
        foreach (reset_tile[r])
          if (reset_tile[r] == message.source && reset_at[r] < message.first_accept)
            last_reset = reset_at[r];
        if (last_reset >= 0 && message.first_delivery - last_reset < bound)
          fail_case($sformatf("%s", message.describe()),
                    $sformatf("no delivery within the drain bound of %0d after its tile's reset", bound),
                    $sformatf("first beat delivered %0d cycles after the reset",
                              message.first_delivery - last_reset));
      end
    endtask

    // Mesh resets with segments in flight
    // Messages started before a reset may be lost or ended with the added beat,
    // and beats of a message taken after the reset must be dropped. Messages
    // started after it must arrive whole.
    task automatic mesh_reset_flight();
      int shift = $urandom_range(1, NT - 1);
      int rounds = 4;
      stream_msg after[$];
      void'($value$plusargs("rounds=%d", rounds));
      env.note($sformatf("seed %0d, shift %0d, %0d rounds", tb_clock::seed, shift, rounds));
      env.shape(50, 70, 25);
      start_progress();
      for (int round = 0; round < rounds; round++) begin
        int hold = $urandom_range(3, 12);
        int open = 0;
        stream_msg queued[$];
        queue_fixed(3, shift, -1, -1, queued);
        env.wait_mesh($urandom_range(200, 1500));
        env.note($sformatf("round %0d: mesh reset for %0d cycles", round + 1, hold));
        env.scoreboard.allow_loss(-1, -1);
        pulse_mesh_reset(hold);

        // Mark the beats that the senders must drop
        env.scoreboard.allow_loss(-1, -1);
        foreach (env.scoreboard.all[i]) begin
          stream_msg message = env.scoreboard.all[i];
          if (message.done || message.lost || message.abandoned) continue;
          if (message.accepted > 0 && message.accepted < message.length()) begin
            message.drop_from = message.accepted;
            open++;
          end
        end
        env.note($sformatf("round %0d: %0d messages open on s_axis at the reset", round + 1, open));
        settle(4096 + 2 * mesh_drain_bound(ROUTE_CFG_RESET) + 500, top_config::watchdog);
      end

      // Send one more message on every channel
      for (int s = 0; s < NT; s++)
        for (int c = 0; c < CHANNELS; c++)
          after.push_back(env.send(s, (s + shift + c) % NT, c, env.random_length()));
      env.drain(top_config::watchdog);
      settle(4096 + 2 * mesh_drain_bound(ROUTE_CFG_RESET) + 500, top_config::watchdog);
      progress_on = 0;
      foreach (after[i])
        if (!after[i].done || after[i].marked)
          fail_case("after the resets", $sformatf("%s delivered whole", after[i].describe()),
                    $sformatf("%0d beats delivered, TUSER %b", after[i].position, after[i].marked));
    endtask
