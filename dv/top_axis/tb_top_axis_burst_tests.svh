// Stream top tests of error and skip counts in bursts

    // Largest lead of a counter over one count a mesh cycle, from its reads
    // Each read is stamped with the cycle in which it completed, so the
    // result can be off by the few cycles of one register access.
    longint poll_lead[NT];
    bit polling[NT];

    task automatic poll_counter(int tile, bit [11:0] addr);
      longint lowest;
      bit [31:0] value;
      bit first = 1;
      poll_lead[tile] = 0;
      polling[tile] = 1;
      while (polling[tile]) begin
        longint mark;
        env.read_reg(tile, addr, value);
        mark = longint'(value) - tb_clock::mesh_cycle;
        if (first || mark < lowest) lowest = mark;
        first = 0;
        if (mark - lowest > poll_lead[tile]) poll_lead[tile] = mark - lowest;
      end
    endtask

    // Wait until a source channel holds the credits asked for
    task automatic wait_credits(int tile, int channel, int unsigned credits, longint limit);
      longint deadline = tb_clock::mesh_cycle + limit;
      bit [31:0] status;
      forever begin
        env.stream_status(tile, channel, status);
        if (status[12:8] == credits) return;
        if (tb_clock::mesh_cycle >= deadline) begin
          fail_case($sformatf("tile %0d channel %0d", tile, channel),
                    $sformatf("%0d credits within %0d cycles", credits, limit),
                    $sformatf("STREAM_STATUS%0d %h", channel, status));
          return;
        end
        env.wait_mesh(20);
      end
    endtask

    // Every receiving channel of a tile skips a full window at once
    // Tile NT - 1 receives on every TID, from the other tiles in turn. While
    // its data segments are poisoned on arrival, each channel sends one
    // single-beat message per credit, so every place of every channel is lost.
    // The receive timeout stays at its largest value until the syncs have
    // made every gap known, and then drops to 1, so all channels skip
    // together and CHANNELS x CHANNEL_SEGMENTS skips arrive within a few
    // dozen cycles.
    task automatic skip_burst();
      int target = NT - 1;
      int rounds = 3;
      int unsigned sync_period = 256;
      int unsigned window = CHANNELS * CHANNEL_SEGMENTS;
      int unsigned lowest_peak = window;
      int unsigned required_peak = window * 3 / 4;
      void'($value$plusargs("rounds=%d", rounds));
      env.note($sformatf("seed %0d, tile %0d receives on %0d channels of %0d segments, %0d rounds",
                         tb_clock::seed, target, CHANNELS, CHANNEL_SEGMENTS, rounds));
      env.shape(0, 100, 0);
      for (int t = 0; t < NT; t++) env.write_reg(t, REG_NI_TIMEOUT, sync_period);
      env.sync_timeout = sync_period;

      for (int round = 0; round < rounds; round++) begin
        bit [31:0] timeout_before;
        bit [31:0] skipped_before[CHANNELS];
        bit [31:0] dropped_before[CHANNELS];
        bit [31:0] value;
        bit [31:0] status;
        int unsigned poisoned_before;
        int unsigned skips_before;
        int unsigned skipped_sum = 0;
        int known = 0;
        longint deadline;
        longint released;
        stream_msg checks[$];
        bit timed_out;
        env.note($sformatf("round %0d of %0d", round + 1, rounds));

        // Hold every skip while the losses build up
        env.write_reg(target, REG_STREAM_TIMEOUT, 32'h0000_FFFF);
        env.read_reg(target, REG_CNT_TIMEOUT, timeout_before);
        for (int c = 0; c < CHANNELS; c++) begin
          env.read_reg(target, REG_STREAM_SKIPPED + 12'(4 * c), skipped_before[c]);
          env.read_reg(target, REG_STREAM_DROPPED + 12'(4 * c), dropped_before[c]);
        end
        poisoned_before = recv_watch::poisoned[target];

        // Lose one single-beat message per credit on every channel
        recv_watch::poison_on[target] = 1;
        env.scoreboard.lose_any = 1;
        for (int c = 0; c < CHANNELS; c++)
          for (int i = 0; i < CHANNEL_SEGMENTS; i++)
            void'(env.send(c % (NT - 1), target, c, 1, 10));
        env.wait_sources(20000);
        env.scoreboard.lose_any = 0;

        // Wait for the syncs to make every gap known
        deadline = tb_clock::mesh_cycle + 4 * sync_period + 4000;
        do begin
          env.wait_mesh(50);
          known = 0;
          for (int c = 0; c < CHANNELS; c++) begin
            env.stream_status(target, c, status);
            known += status[1];
          end
        end while (known < CHANNELS && tb_clock::mesh_cycle < deadline);
        env.note($sformatf("round %0d: %0d of %0d channels wait for a missing segment", round + 1,
                           known, CHANNELS));
        if (known < CHANNELS)
          fail_case($sformatf("round %0d", round + 1), $sformatf("GAP set on all %0d channels", CHANNELS),
                    $sformatf("%0d channels", known));
        for (int c = 0; c < CHANNELS; c++) begin
          env.stream_status(c % (NT - 1), c, status);
          if (status[12:8] != 0)
            fail_case($sformatf("round %0d, tile %0d channel %0d", round + 1, c % (NT - 1), c),
                      "every credit out", $sformatf("STREAM_STATUS%0d %h", c, status));
        end
        recv_watch::poison_on[target] = 0;
        wait (!recv_watch::poison_busy[target]);
        if (recv_watch::poisoned[target] - poisoned_before != window)
          fail_case($sformatf("round %0d", round + 1), $sformatf("%0d segments poisoned", window),
                    $sformatf("%0d", recv_watch::poisoned[target] - poisoned_before));

        // Let every channel skip at once
        recv_watch::restart(target);
        skips_before = recv_watch::skips[target];
        fork
          poll_counter(target, REG_CNT_TIMEOUT);
        join_none
        env.write_reg(target, REG_STREAM_TIMEOUT, 1);
        released = tb_clock::mesh_cycle;
        env.wait_mesh(300);
        polling[target] = 0;
        env.wait_mesh(2 * sync_period + 500);
        env.note($sformatf(
                 "round %0d: %0d skips from cycle %0d to %0d after the timeout fell, at most %0d in a cycle, peak backlog %0d at one count a cycle, counter lead %0d by its reads",
                 round + 1, recv_watch::skips[target] - skips_before,
                 recv_watch::first_skip[target] - released, recv_watch::last_skip[target] - released,
                 recv_watch::most_at_once[target], recv_watch::backlog_peak[target],
                 poll_lead[target]));
        if (recv_watch::backlog_peak[target] < lowest_peak)
          lowest_peak = recv_watch::backlog_peak[target];

        // Check the counts against the segments lost
        env.read_reg(target, REG_CNT_TIMEOUT, value);
        if (value - timeout_before != window)
          fail_case($sformatf("round %0d, tile %0d", round + 1, target),
                    $sformatf("CNT_TIMEOUT up by %0d", window),
                    $sformatf("up by %0d (%0d to %0d)", value - timeout_before, timeout_before, value));
        if (recv_watch::skips[target] - skips_before != value - timeout_before)
          fail_case($sformatf("round %0d, tile %0d", round + 1, target),
                    $sformatf("CNT_TIMEOUT up by the %0d skips of the receiver",
                              recv_watch::skips[target] - skips_before),
                    $sformatf("up by %0d", value - timeout_before));
        for (int c = 0; c < CHANNELS; c++) begin
          bit [31:0] skipped;
          bit [31:0] dropped;
          env.read_reg(target, REG_STREAM_SKIPPED + 12'(4 * c), skipped);
          env.read_reg(target, REG_STREAM_DROPPED + 12'(4 * c), dropped);
          skipped_sum += skipped - skipped_before[c];
          if (skipped - skipped_before[c] != CHANNEL_SEGMENTS)
            fail_case($sformatf("round %0d, tile %0d channel %0d", round + 1, target, c),
                      $sformatf("STREAM_SKIPPED%0d up by %0d", c, CHANNEL_SEGMENTS),
                      $sformatf("up by %0d", skipped - skipped_before[c]));
          if (dropped != dropped_before[c])
            fail_case($sformatf("round %0d, tile %0d channel %0d", round + 1, target, c),
                      $sformatf("STREAM_DROPPED%0d unchanged, no segment arriving late", c),
                      $sformatf("up by %0d", dropped - dropped_before[c]));
        end
        if (skipped_sum != value - timeout_before)
          fail_case($sformatf("round %0d, tile %0d", round + 1, target),
                    $sformatf("CNT_TIMEOUT up by the sum of STREAM_SKIPPED, %0d", skipped_sum),
                    $sformatf("up by %0d", value - timeout_before));
        env.read_reg(target, REG_INT_STATUS, value);
        if (!value[4])
          fail_case($sformatf("round %0d, tile %0d", round + 1, target), "NI_TIMEOUT status set",
                    $sformatf("INT_STATUS %h", value));
        env.write_reg(target, REG_INT_STATUS, 32'h10);

        // Check that every channel carries a message again
        env.write_reg(target, REG_STREAM_TIMEOUT, 0);
        for (int c = 0; c < CHANNELS; c++)
          wait_credits(c % (NT - 1), c, CHANNEL_SEGMENTS, 4 * sync_period + 2000);
        for (int c = 0; c < CHANNELS; c++)
          checks.push_back(env.send(c % (NT - 1), target, c, $urandom_range(1, 30), 10));
        env.wait_delivered(checks, 20000, timed_out);
        foreach (checks[i])
          if (!checks[i].done || checks[i].marked)
            fail_case($sformatf("round %0d", round + 1), $sformatf("%s delivered whole", checks[i].describe()),
                      $sformatf("%0d beats delivered, ended %b, TUSER %b", checks[i].position,
                                checks[i].done, checks[i].marked));
      end
      env.drain(20000);
      env.note($sformatf("lowest peak backlog of the rounds %0d, required %0d", lowest_peak,
                         required_peak));
      if (lowest_peak < required_peak)
        fail_case("skip_burst", $sformatf("a backlog of at least %0d skips at one count a cycle",
                                          required_peak), $sformatf("%0d", lowest_peak));
    endtask

    // Two tiles send single beats on every channel to fused-off tiles
    // Tiles 1 and 3 are fused off. Every channel of tiles 0 and 2 sends runs
    // of single-beat messages, each run to one of the two, so a channel marked
    // by a notice moves on to a new generation with full credits at the next
    // run, and notices of segments still out return while the marked
    // channels drop at full rate. Every message is counted once in CNT_DECERR.
    task automatic decerr_burst();
      int sources[2] = '{0, 2};
      int dead[2] = '{1, 3};
      int unsigned per_channel = top_config::messages;
      int unsigned longest_run = 12;
      int unsigned queued[NT];
      bit [31:0] decerr_before[NT];
      bit [31:0] sent_before[NT][CHANNELS];
      bit [31:0] notices_before[NT][CHANNELS];
      longint started;
      longint elapsed;
      if (NT != 4) begin
        fail_case("decerr_burst", "a 2 x 2 mesh", $sformatf("%0d x %0d", MESH_X, MESH_Y));
        return;
      end
      void'($value$plusargs("longest_run=%d", longest_run));
      env.note($sformatf("seed %0d, tiles 1 and 3 fused off, %0d messages per channel in runs of 1 to %0d",
                         tb_clock::seed, per_channel, longest_run));
      env.shape(0, 100, 100);
      env.scoreboard.unreachable[1] = 1;
      env.scoreboard.unreachable[3] = 1;
      foreach (sources[i]) begin
        int s = sources[i];
        env.read_reg(s, REG_CNT_DECERR, decerr_before[s]);
        for (int c = 0; c < CHANNELS; c++) begin
          env.read_reg(s, REG_STREAM_SENT + 12'(4 * c), sent_before[s][c]);
          env.read_reg(s, REG_STREAM_NOTICES + 12'(4 * c), notices_before[s][c]);
        end
      end

      // Queue runs of messages, alternating the dead tile
      foreach (sources[i]) begin
        int s = sources[i];
        queued[s] = 0;
        for (int c = 0; c < CHANNELS; c++) begin
          int unsigned left = per_channel;
          int pick = $urandom_range(0, 1);
          while (left != 0) begin
            int unsigned run = $urandom_range(1, longest_run);
            if (run > left) run = left;
            for (int k = 0; k < run; k++) void'(env.send(s, dead[pick], c, 1, 10));
            left -= run;
            queued[s] += run;
            pick = 1 - pick;
          end
        end
      end
      started = tb_clock::mesh_cycle;
      foreach (sources[i]) begin
        automatic int s = sources[i];
        fork
          poll_counter(s, REG_CNT_DECERR);
        join_none
      end
      env.wait_sources(40 * per_channel * CHANNELS + 20000);
      elapsed = tb_clock::mesh_cycle - started;
      env.wait_mesh(decerr_bound(ROUTE_CFG_RESET) + 500);
      foreach (sources[i]) polling[sources[i]] = 0;
      env.wait_mesh(200);

      // Check one count per message and a notice per segment sent
      foreach (sources[i]) begin
        int s = sources[i];
        bit [31:0] value;
        int unsigned sent_sum = 0;
        int unsigned notice_sum = 0;
        env.read_reg(s, REG_CNT_DECERR, value);
        for (int c = 0; c < CHANNELS; c++) begin
          bit [31:0] sent;
          bit [31:0] notices;
          env.read_reg(s, REG_STREAM_SENT + 12'(4 * c), sent);
          env.read_reg(s, REG_STREAM_NOTICES + 12'(4 * c), notices);
          sent_sum += sent - sent_before[s][c];
          notice_sum += notices - notices_before[s][c];
          if (notices - notices_before[s][c] < sent - sent_before[s][c])
            fail_case($sformatf("tile %0d channel %0d", s, c),
                      $sformatf("a notice for each of its %0d segments", sent - sent_before[s][c]),
                      $sformatf("STREAM_NOTICES%0d up by %0d", c, notices - notices_before[s][c]));
        end
        env.note($sformatf(
                 "tile %0d: %0d messages taken in %0d cycles, %0d segments sent, %0d notices, CNT_DECERR up by %0d, counter lead %0d by its reads",
                 s, queued[s], elapsed, sent_sum, notice_sum, value - decerr_before[s],
                 poll_lead[s]));
        if (value - decerr_before[s] != queued[s])
          fail_case($sformatf("tile %0d", s),
                    $sformatf("CNT_DECERR up by %0d, one per message to a fused-off tile", queued[s]),
                    $sformatf("up by %0d (%0d to %0d)", value - decerr_before[s], decerr_before[s],
                              value));
        if (sent_sum > queued[s])
          fail_case($sformatf("tile %0d", s), $sformatf("at most %0d segments sent", queued[s]),
                    $sformatf("%0d", sent_sum));
      end
      env.check_counter_all(REG_CNT_TIMEOUT, "CNT_TIMEOUT", 0);
    endtask
