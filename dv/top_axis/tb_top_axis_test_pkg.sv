// Stream top testbench tests

package tb_top_axis_test_pkg;
  import tb_top_axis_pkg::*;
  import tb_top_axis_agent_pkg::*;
  import tb_top_axis_env_pkg::*;

  // The tests
  class top_tests;
    top_env env;

    function new(top_env env);
      this.env = env;
    endfunction

    task automatic run();
      fault_fuses();
      env.start();
      env.power_on();
      case (env.name)
        "smoke": smoke();
        "random": random();
        "credit_stall": credit_stall();
        "credit_loss": credit_loss();
        "segment_loss": segment_loss();
        "quiet_loss": quiet_loss();
        "credit_limit": credit_limit();
        "dest_cut": dest_cut();
        "mesh_reset": mesh_reset();
        "tile_reset": tile_reset();
        "perf": perf();
        "decerr_end": decerr_end();
        "uncredited_drop": uncredited_drop();
        "late_segment": late_segment();
        "boundary_loss": boundary_loss();
        "stale_notice": stale_notice();
        "sender_reset": sender_reset();
        "mesh_reset_flight": mesh_reset_flight();
        "skip_burst": skip_burst();
        "decerr_burst": decerr_burst();
        default: env.fail($sformatf("no test named %s", env.name));
      endcase
    endtask

    // Every tile sends a few messages on every channel to a fixed tile
    task automatic smoke();
      env.shape(0, 100, 0);
      for (int s = 0; s < NT; s++) begin
        for (int c = 0; c < CHANNELS; c++) begin
          int target = (s + 1 + c) % NT;
          void'(env.send(s, target, c, 1, 0));
          void'(env.send(s, target, c, 5, 0));
          void'(env.send(s, target, c, 30, 20));
        end
      end
      env.drain(20000);
      env.check_counter_all(REG_CNT_TIMEOUT, "CNT_TIMEOUT", 0);
      env.check_counter_all(REG_CNT_DECERR, "CNT_DECERR", 0);
    endtask

    // All to all with random gaps, TKEEP and channel interleaving
    task automatic random();
      env.shape(20, 70, 25);
      env.note($sformatf("%0d messages per channel", top_config::messages));
      env.traffic(top_config::messages);
      env.wait_mesh(100);
      env.drain(top_config::watchdog);
      if (env.scoreboard.delivered_marked != 0 || env.scoreboard.lost_whole != 0)
        env.fail("messages were marked or lost without a fault");
      env.check_counter_all(REG_CNT_TIMEOUT, "CNT_TIMEOUT", 0);
      env.check_counter_all(REG_CNT_DECERR, "CNT_DECERR", 0);
      env.check_counter_all(REG_CNT_SLVERR, "CNT_SLVERR", 0);
    endtask

    // One receiving tile stops taking beats while the others flow
    task automatic credit_stall();
      int stalled_source = tile_of(0, 0);
      int stalled_target = tile_of(2, 1);
      longint unsigned taken;
      longint unsigned taken_before;
      bit [31:0] status;
      stream_msg stalled[$];
      bit timed_out;
      env.shape(10, 80, 0);
      env.sinks[stalled_target].stall = 1;
      env.excluded_source[stalled_source] = 1;
      env.excluded_target[stalled_target] = 1;
      for (int c = 0; c < CHANNELS; c++) env.owner[stalled_target][c] = stalled_source;

      // Fill the stalled channel until s_axis holds
      for (int i = 0; i < 12; i++)
        stalled.push_back(env.send(stalled_source, stalled_target, 0, 20, 0));
      env.traffic(top_config::messages);
      do begin
        taken_before = env.sources[stalled_source].beats_taken;
        env.wait_mesh(1500);
      end while (env.sources[stalled_source].beats_taken != taken_before);
      taken = env.sources[stalled_source].beats_taken;
      env.note($sformatf(
               "tile %0d took %0d beats for channel 0 before it held", stalled_source, taken));
      env.stream_status(stalled_source, 0, status);
      env.note($sformatf("tile %0d STREAM_STATUS0 %h while stalled", stalled_source, status));
      if (status[12:8] != 0)
        env.fail($sformatf("stalled channel holds %0d credits, expected 0", status[12:8]));
      if (taken > 240)
        env.fail($sformatf(
                 "tile %0d took %0d beats with its receiver stalled", stalled_source, taken));

      // The other channels finish while the stall lasts
      while (env.active_channels != 0 && tb_clock::mesh_cycle < top_config::watchdog / 2)
        env.wait_mesh(64);
      env.excluded_source[stalled_source] = 0;
      for (int t = 0; t < NT; t++) begin
        if (t == stalled_source) continue;
        for (int c = 0; c < CHANNELS; c++) begin
          if (env.channel_messages[t][c] != top_config::messages)
            env.fail($sformatf(
                     "channel %0d.%0d sent %0d of %0d messages during the stall",
                     t,
                     c,
                     env.channel_messages[t][c],
                     top_config::messages
                     ));
        end
      end
      env.note($sformatf("%0d messages owed at the end of the stall", env.scoreboard.owed()));

      // Release the receiver
      env.sinks[stalled_target].stall = 0;
      env.wait_delivered(stalled, 20000, timed_out);
      if (timed_out) env.fail("stalled channel did not finish after its receiver was released");
      env.drain(20000);
      env.stream_status(stalled_source, 0, status);
      if (status[12:8] != CHANNEL_SEGMENTS)
        env.fail(
            $sformatf(
            "channel holds %0d credits at the end, expected %0d", status[12:8], CHANNEL_SEGMENTS));
      env.check_counter_all(REG_CNT_TIMEOUT, "CNT_TIMEOUT", 0);
    endtask

    // Segments of a message, gap-free source at the reset segment length
    function int segments_of(int unsigned length);
      int unsigned beats_per_segment = SEGMENT_FLITS * (FLIT_W / 64 - 1);
      return (length + beats_per_segment - 1) / beats_per_segment;
    endfunction

    // Fault tests use one channel between two neighbors, east from the source
    localparam int FAULT_SOURCE = 5;
    localparam int FAULT_TARGET = 6;
    localparam int SYNC_TIMEOUT = 512;

    // Mesh cycles from a receiver's decision to the m_axis handshake, with
    // the sink always ready
    localparam int DELIVERY_SLACK = 64;

    // Longest time a channel whose destination becomes unreachable holds
    // s_axis at zero load, from the first cycle one of its beats waits
    function int unsigned unreachable_hold_bound(bit [31:0] route_cfg, int unsigned sync_timeout);
      return sync_timeout + decerr_bound(route_cfg) + 64;
    endfunction

    // The last credit packet of a burst is lost with the link it crosses
    task automatic credit_loss();
      stream_msg burst[$];
      int segments = 0;
      bit timed_out;
      bit [31:0] status;
      bit [31:0] value;
      env.shape(0, 100, 0);
      if (top_config::short_bounds) env.short_bounds(SYNC_TIMEOUT);
      else for (int t = 0; t < NT; t++) env.write_reg(t, REG_NI_TIMEOUT, SYNC_TIMEOUT);

      // Arm at the source's east port for the credit total of the whole burst
      for (int i = 0; i < 5; i++) begin
        int unsigned length = i == 4 ? 20 : $urandom_range(1, 30);
        segments += segments_of(length);
        burst.push_back(env.send(FAULT_SOURCE, FAULT_TARGET, 1, length, 10));
      end
      link_force::arm(FAULT_SOURCE, EAST, lnc_pkg::MSG_STREAM_CREDIT, FAULT_TARGET, -1, segments,
                      1);
      fork
        begin
          longint deadline = tb_clock::mesh_cycle + 5000;
          while (!link_force::cut[FAULT_SOURCE][EAST] && tb_clock::mesh_cycle < deadline)
          env.wait_mesh(1);
        end
      join
      if (!link_force::cut[FAULT_SOURCE][EAST]) begin
        env.fail($sformatf("no credit packet with total %0d crossed the link", segments));
        return;
      end
      env.stream_status(FAULT_SOURCE, 1, status);
      env.note($sformatf("source STREAM_STATUS1 %h after the loss", status));
      if (status[12:8] == CHANNEL_SEGMENTS)
        env.fail("credits were whole before any sync could repair them");
      env.wait_delivered(burst, 5000, timed_out);
      if (timed_out) env.fail("burst not delivered");

      // The sync brings the total back
      do begin
        env.wait_mesh(100);
        env.stream_status(FAULT_SOURCE, 1, status);
      end while (status[12:8] != CHANNEL_SEGMENTS && tb_clock::mesh_cycle <
                 link_force::cut_cycle[FAULT_SOURCE][EAST] + SYNC_TIMEOUT + 6000);
      env.note($sformatf(
               "source STREAM_STATUS1 %h %0d cycles after the loss",
               status,
               tb_clock::mesh_cycle - link_force::cut_cycle[FAULT_SOURCE][EAST]
               ));
      if (status[12:8] != CHANNEL_SEGMENTS)
        env.fail(
            $sformatf(
            "source holds %0d credits after the sync, expected %0d", status[12:8], CHANNEL_SEGMENTS
            ));

      // The channel still moves to another target and back
      burst.delete();
      burst.push_back(env.send(FAULT_SOURCE, tile_of(0, 3), 1, 40, 10));
      env.wait_delivered(burst, 20000, timed_out);
      burst.push_back(env.send(FAULT_SOURCE, FAULT_TARGET, 1, 40, 10));
      env.drain(30000);
      env.read_reg(FAULT_TARGET, REG_CNT_TIMEOUT, value);
      if (value != 0) env.fail($sformatf("receiver CNT_TIMEOUT %0d, expected 0", value));
      if (env.scoreboard.delivered_marked != 0)
        env.fail("a message was marked although only a credit was lost");
    endtask

    // The segment with the last beat of a burst is lost with the link it crosses
    task automatic segment_loss();
      stream_msg burst[$];
      stream_msg last_message;
      bit timed_out;
      bit [31:0] value;
      bit [31:0] status;
      longint cut_at;
      env.shape(0, 100, 0);
      if (top_config::short_bounds) env.short_bounds(SYNC_TIMEOUT);
      else for (int t = 0; t < NT; t++) env.write_reg(t, REG_NI_TIMEOUT, SYNC_TIMEOUT);

      // Arm at the target's west port for the last segment of the last message
      for (int i = 0; i < 4; i++)
        burst.push_back(env.send(FAULT_SOURCE, FAULT_TARGET, 2, $urandom_range(1, 30), 10));
      last_message = env.send(FAULT_SOURCE, FAULT_TARGET, 2, 20, 10);
      link_force::arm(FAULT_TARGET, WEST, lnc_pkg::MSG_STREAM_DATA, FAULT_SOURCE, 1, -1, 5);
      env.wait_delivered(burst, 5000, timed_out);
      if (timed_out) env.fail("burst not delivered");
      env.wait_mesh(300);
      if (!link_force::cut[FAULT_TARGET][WEST]) begin
        env.fail("the last segment never crossed the link");
        return;
      end
      cut_at = link_force::cut_cycle[FAULT_TARGET][WEST];
      env.scoreboard.allow_loss(FAULT_SOURCE, FAULT_TARGET);
      env.note($sformatf("message before the loss delivered %0d of 20 beats", last_message.position
               ));

      // Wait for the sync and the skip, then send one more message
      fork
        begin
          longint deadline = cut_at + SYNC_TIMEOUT + 12000;
          do begin
            env.wait_mesh(200);
            env.read_reg(FAULT_TARGET, REG_CNT_TIMEOUT, value);
          end while (value == 0 && tb_clock::mesh_cycle < deadline);
        end
      join
      env.note($sformatf(
               "receiver CNT_TIMEOUT %0d after %0d cycles", value, tb_clock::mesh_cycle - cut_at));
      if (value != 1) env.fail($sformatf("receiver CNT_TIMEOUT %0d, expected 1", value));
      env.read_reg(FAULT_TARGET, REG_INT_STATUS, value);
      if (!value[4]) env.fail("receiver NI_TIMEOUT interrupt status not set");
      env.wait_mesh(500);
      env.stream_status(FAULT_SOURCE, 2, status);
      if (status[12:8] != CHANNEL_SEGMENTS)
        env.fail(
            $sformatf(
            "source holds %0d credits after the skip, expected %0d", status[12:8], CHANNEL_SEGMENTS
            ));
      burst.delete();
      burst.push_back(env.send(FAULT_SOURCE, FAULT_TARGET, 2, 7, 10));
      env.drain(20000);
      if (env.scoreboard.delivered_marked != 1 || env.scoreboard.end_beats_added != 1)
        env.fail($sformatf(
                 "%0d messages marked with %0d end beats added, expected 1 and 1",
                 env.scoreboard.delivered_marked,
                 env.scoreboard.end_beats_added
                 ));
    endtask

    // The segment with the last beat of a channel's final message is lost
    // The receiver ends the message with an added beat once it skips the
    // segment, with no later message on the channel.
    task automatic quiet_loss();
      stream_msg burst[$];
      stream_msg last_message;
      bit timed_out;
      bit [31:0] value;
      bit [31:0] status;
      longint cut_at;
      longint gap_at = -1;
      longint skip_at = -1;
      longint closed_at = -1;
      int unsigned timeout = 300;
      int unsigned bound;
      env.shape(0, 100, 0);
      if (top_config::short_bounds) env.short_bounds(SYNC_TIMEOUT);
      else for (int t = 0; t < NT; t++) env.write_reg(t, REG_NI_TIMEOUT, SYNC_TIMEOUT);
      env.write_reg(FAULT_TARGET, REG_STREAM_TIMEOUT, timeout);
      env.read_reg(FAULT_TARGET, REG_STREAM_TIMEOUT, value);
      if (value != timeout)
        env.fail($sformatf("STREAM_TIMEOUT reads %0d after writing %0d", value, timeout));
      bound = SYNC_TIMEOUT + timeout +
          drain_bound(top_config::short_bounds ? SHORT_ROUTE_CFG : ROUTE_CFG_RESET);

      // Arm at the target's west port for the last segment of the last message
      for (int i = 0; i < 4; i++)
        burst.push_back(env.send(FAULT_SOURCE, FAULT_TARGET, 2, $urandom_range(1, 30), 10));
      last_message = env.send(FAULT_SOURCE, FAULT_TARGET, 2, 20, 10);
      link_force::arm(FAULT_TARGET, WEST, lnc_pkg::MSG_STREAM_DATA, FAULT_SOURCE, 1, -1, 5);
      env.wait_delivered(burst, 5000, timed_out);
      if (timed_out) env.fail("burst not delivered");
      env.wait_mesh(300);
      if (!link_force::cut[FAULT_TARGET][WEST]) begin
        env.fail("the last segment never crossed the link");
        return;
      end
      cut_at = link_force::cut_cycle[FAULT_TARGET][WEST];
      env.scoreboard.allow_loss(FAULT_SOURCE, FAULT_TARGET);
      env.note($sformatf("message before the loss delivered %0d of 20 beats", last_message.position
               ));

      // Watch the gap and the end of the message
      while (!last_message.done && tb_clock::mesh_cycle < cut_at + bound + 2000) begin
        env.stream_status(FAULT_TARGET, 2, status);
        if (status[1] && gap_at < 0) gap_at = tb_clock::mesh_cycle;
        if (!status[1] && gap_at >= 0 && skip_at < 0) skip_at = tb_clock::mesh_cycle;
      end
      closed_at = tb_clock::mesh_cycle;
      env.note($sformatf(
               "gap seen at %0d, skip at %0d, message ended %0d cycles after the loss, bound %0d",
               gap_at - cut_at,
               skip_at - cut_at,
               closed_at - cut_at,
               bound
               ));
      if (!last_message.done || !last_message.marked)
        env.fail("the message that lost its last segment was not ended with TUSER");
      else if (closed_at - cut_at > bound)
        env.fail($sformatf(
                 "the message ended %0d cycles after the loss, bound %0d", closed_at - cut_at, bound
                 ));
      if (gap_at < 0 || skip_at < 0 || skip_at - gap_at < timeout - 64 ||
          skip_at - gap_at > timeout + 64)
        env.fail($sformatf(
                 "the gap lasted %0d cycles, STREAM_TIMEOUT %0d", skip_at - gap_at, timeout));
      env.read_reg(FAULT_TARGET, REG_CNT_TIMEOUT, value);
      if (value != 1) env.fail($sformatf("receiver CNT_TIMEOUT %0d, expected 1", value));
      env.wait_mesh(500);
      env.stream_status(FAULT_SOURCE, 2, status);
      if (status[12:8] != CHANNEL_SEGMENTS)
        env.fail(
            $sformatf(
            "source holds %0d credits after the skip, expected %0d", status[12:8], CHANNEL_SEGMENTS
            ));
      env.drain(20000);
      if (env.scoreboard.delivered_marked != 1 || env.scoreboard.end_beats_added != 1)
        env.fail($sformatf(
                 "%0d messages marked with %0d end beats added, expected 1 and 1",
                 env.scoreboard.delivered_marked,
                 env.scoreboard.end_beats_added
                 ));
    endtask

    // Fill a stalled receiver at a credit count and return the segments held
    task automatic fill_stalled(int credits, output int held, output bit [31:0] status);
      stream_msg burst[$];
      bit [31:0] target_status;
      longint unsigned taken_before;
      bit timed_out;
      env.write_reg(FAULT_SOURCE, REG_STREAM_CREDITS, credits);
      env.sinks[FAULT_TARGET].stall = 1;
      for (int i = 0; i < 12; i++) burst.push_back(env.send(FAULT_SOURCE, FAULT_TARGET, 1, 20, 0));
      do begin
        taken_before = env.sources[FAULT_SOURCE].beats_taken;
        env.wait_mesh(1000);
      end while (env.sources[FAULT_SOURCE].beats_taken != taken_before);
      env.stream_status(FAULT_SOURCE, 1, status);
      env.stream_status(FAULT_TARGET, 1, target_status);
      held = int'(8'(status[23:16] - target_status[31:24]));
      env.note($sformatf(
               "%0d credits: source STREAM_STATUS1 %h, target %h, %0d segments past the reader",
               credits,
               status,
               target_status,
               held
               ));
      env.sinks[FAULT_TARGET].stall = 0;
      env.wait_delivered(burst, 20000, timed_out);
      if (timed_out) env.fail($sformatf("burst at %0d credits not delivered", credits));
      env.wait_mesh(300);
    endtask

    // The credit register limits the segments a channel has out
    // The count changes between messages. With the receiver stalled, the
    // segments past its reader are those sent and one open at the source.
    task automatic credit_limit();
      int held;
      bit [31:0] status;
      bit [31:0] value;
      bit error;
      bit aborted;
      env.shape(0, 100, 0);
      env.read_reg(FAULT_SOURCE, REG_STREAM_CREDITS, value);
      if (value != CHANNEL_SEGMENTS)
        env.fail($sformatf("STREAM_CREDITS reset %0d, expected %0d", value, CHANNEL_SEGMENTS));
      env.apbs[FAULT_SOURCE].access(1, REG_STREAM_CREDITS, CHANNEL_SEGMENTS + 1, value, error,
                                    aborted);
      if (!error) env.fail("STREAM_CREDITS took a value above CHANNEL_SEGMENTS");
      env.excluded_source[FAULT_SOURCE] = 1;
      env.excluded_target[FAULT_TARGET] = 1;

      fill_stalled(1, held, status);
      if (status[12:8] != 0) env.fail($sformatf("%0d credits held while stalled", status[12:8]));
      if (held < 1 || held > 2)
        env.fail($sformatf("%0d segments past the reader with 1 credit, expected 1 or 2", held));
      env.stream_status(FAULT_SOURCE, 1, status);
      if (status[12:8] != 1)
        env.fail($sformatf("%0d credits held after the burst, expected 1", status[12:8]));

      fill_stalled(3, held, status);
      if (held < 3 || held > 4)
        env.fail($sformatf("%0d segments past the reader with 3 credits, expected 3 or 4", held));
      env.stream_status(FAULT_SOURCE, 1, status);
      if (status[12:8] != 3)
        env.fail($sformatf("%0d credits held after the burst, expected 3", status[12:8]));

      fill_stalled(CHANNEL_SEGMENTS, held, status);
      if (held < CHANNEL_SEGMENTS || held > CHANNEL_SEGMENTS + 1)
        env.fail($sformatf("%0d segments past the reader with %0d credits", held, CHANNEL_SEGMENTS
                 ));
      env.drain(20000);
      env.check_counter_all(REG_CNT_TIMEOUT, "CNT_TIMEOUT", 0);
    endtask

    // A receiving tile loses its four links while traffic flows
    // The source then sends to it on channel 0 in three batches: the first
    // finds it unreachable, the second runs while the channel is marked, and
    // the third comes after a drain bound, when the channel probes its route.
    // The source's other channels send to reachable tiles in the first and
    // third batch, and none of their messages may wait at s_axis behind
    // channel 0 for longer than the hold bound.
    task automatic dest_cut();
      int target = tile_of(1, 2);
      int source = tile_of(3, 0);
      int unsigned count = 0;
      int unsigned batch_size = 4;
      bit [31:0] route_cfg = top_config::short_bounds ? SHORT_ROUTE_CFG : ROUTE_CFG_RESET;
      int unsigned wait_bound;
      int reachable[CHANNELS];
      longint cut_at;
      longint sent_at;
      longint marked_at = -1;
      longint worst_wait = 0;
      int waited = 0;
      bit [31:0] value;
      bit [31:0] status;
      bit [31:0] decerr_before;
      bit [31:0] batch_before;
      bit [31:0] notices;
      bit [31:0] notices_seen;
      stream_msg late[$];
      stream_msg others[$];
      bit timed_out;
      env.shape(10, 80, 0);
      if (top_config::short_bounds) env.short_bounds(512);
      wait_bound = unreachable_hold_bound(route_cfg, env.sync_timeout);
      env.scoreboard.open_end_allowed = 1;
      env.excluded_source[source] = 1;
      for (int c = 0; c < CHANNELS; c++) env.owner[target][c] = source;

      // Keep one reachable tile per other channel of the source
      for (int c = 1; c < CHANNELS; c++) begin
        reachable[c] = (source + 4 * c) % NT;
        env.owner[reachable[c]][c] = source;
        env.sinks[reachable[c]].ready_percent = 100;
      end
      env.traffic(top_config::messages);
      env.wait_mesh(800);

      // Cut the target off
      env.excluded_source[target] = 1;
      env.excluded_target[target] = 1;
      env.scoreboard.allow_loss(-1, -1);
      env.write_reg(target, REG_FAULT_SET, 32'hF);
      cut_at = tb_clock::mesh_cycle;
      env.wait_mesh(300);
      env.scoreboard.allow_loss(-1, -1);
      env.scoreboard.unreachable[target] = 1;
      env.scoreboard.cut_off[target] = 1;
      env.read_reg(target, REG_FAULT_MAP, value);
      env.note($sformatf("target FAULT_MAP %h", value));

      // Send the first batch, which finds the target unreachable
      env.sources[source].watch_channel = 0;
      env.read_reg(source, REG_CNT_DECERR, decerr_before);
      sent_at = tb_clock::mesh_cycle;
      late_batch(source, target, reachable, batch_size, 1, late, others);
      count += batch_size;
      env.wait_source(source, 20000);
      env.note($sformatf(
               "first batch to the cut tile taken in %0d cycles", tb_clock::mesh_cycle - sent_at));
      do begin
        env.stream_status(source, 0, status);
        if (status[0]) marked_at = tb_clock::mesh_cycle;
        else env.wait_mesh(50);
      end while (marked_at < 0 && tb_clock::mesh_cycle < sent_at + decerr_bound(
          route_cfg
      ) + 2000);
      if (marked_at < 0) env.fail("channel 0 not marked unreachable after the first batch");
      env.note($sformatf(
               "channel 0 marked unreachable %0d cycles after the first batch started",
               marked_at - sent_at
               ));

      // Send the second batch while the channel is marked
      // The other channels are delivered first, so that no segment of theirs
      // waits for a credit in front of channel 0.
      env.wait_delivered(others, 20000, timed_out);
      if (timed_out) env.fail("messages to reachable tiles not delivered");
      env.read_reg(source, REG_CNT_DECERR, batch_before);
      late_batch(source, target, reachable, batch_size, 0, late, others);
      count += batch_size;
      env.wait_source(source, 20000);
      env.wait_mesh(100);
      env.read_reg(source, REG_CNT_DECERR, value);

      // Allow the first batch's message in progress at the mark to be
      // counted now, with a late notice for one of its segments
      if (value - batch_before < batch_size || value - batch_before > batch_size + 1)
        env.fail($sformatf(
                 "source counted %0d DECERR for %0d messages dropped while marked",
                 value - batch_before,
                 batch_size
                 ));
      for (int i = late.size() - batch_size; i < late.size(); i++) begin
        env.note(
            $sformatf(
            "%s dropped while marked, held %0d cycles at s_axis", late[i].describe(), late[i].held
            ));
        if (late[i].held != 0)
          env.fail($sformatf(
                   "%s was held %0d cycles at s_axis although its channel was marked",
                   late[i].describe(),
                   late[i].held
                   ));
      end

      // Send the third batch once a drain bound has passed since the last notice
      // The channel probes its route then, and the probe's own notice after a
      // quiet drain bound ends the wait too.
      env.read_reg(source, REG_STREAM_NOTICES, notices_seen);
      begin
        longint quiet_since = tb_clock::mesh_cycle;
        longint give_up = tb_clock::mesh_cycle + 4 * drain_bound(route_cfg);
        forever begin
          env.wait_mesh(200);
          env.read_reg(source, REG_STREAM_NOTICES, notices);
          if (tb_clock::mesh_cycle - quiet_since >= drain_bound(route_cfg) + 200) break;
          if (tb_clock::mesh_cycle >= give_up) begin
            env.fail($sformatf(
                     "notices for channel 0 kept coming for %0d cycles", 4 * drain_bound(route_cfg)
                     ));
            break;
          end
          if (notices != notices_seen) begin
            if (tb_clock::mesh_cycle - quiet_since >= drain_bound(route_cfg)) break;
            notices_seen = notices;
            quiet_since  = tb_clock::mesh_cycle;
          end
        end
      end
      env.note("third batch, after a drain bound without a notice");
      env.read_reg(source, REG_CNT_DECERR, batch_before);
      late_batch(source, target, reachable, batch_size, 1, late, others);
      count += batch_size;
      env.wait_source(source, 20000);
      env.wait_mesh(100);
      env.read_reg(source, REG_CNT_DECERR, value);
      if (value - batch_before != batch_size)
        env.fail($sformatf(
                 "source counted %0d DECERR for the %0d messages of the third batch",
                 value - batch_before,
                 batch_size
                 ));
      env.note(
          $sformatf(
          "%0d messages to the cut tile taken in %0d cycles", count, tb_clock::mesh_cycle - sent_at
          ));
      env.wait_mesh(2000 > decerr_bound(route_cfg) ? 2000 : decerr_bound(route_cfg) + 500);
      env.read_reg(source, REG_CNT_DECERR, value);
      env.stream_status(source, 0, status);
      env.note($sformatf("source CNT_DECERR %0d, STREAM_STATUS0 %h", value - decerr_before, status
               ));
      if (value - decerr_before < count || value - decerr_before > count + CHANNEL_SEGMENTS - 1 + (tb_clock::mesh_cycle - sent_at) / env.sync_timeout + 1)
        env.fail($sformatf(
                 "source counted %0d DECERR for %0d messages", value - decerr_before, count));
      if (!status[0]) env.fail("channel not marked unreachable");
      if (value - decerr_before != count)
        env.fail($sformatf(
                 "source CNT_DECERR %0d for %0d messages, expected one each",
                 value - decerr_before,
                 count
                 ));

      // Check the waits behind channel 0
      foreach (env.scoreboard.all[i]) begin
        stream_msg message = env.scoreboard.all[i];
        if (message.source != source || message.channel == 0 || message.first_accept < sent_at)
          continue;
        waited++;
        if (message.held_behind > worst_wait) worst_wait = message.held_behind;
        if (message.held_behind > wait_bound)
          env.fail($sformatf(
                   "%s waited %0d cycles at s_axis behind channel 0, bound %0d",
                   message.describe(),
                   message.held_behind,
                   wait_bound
                   ));
      end
      env.note($sformatf(
               "%0d messages to reachable tiles waited at most %0d cycles behind channel 0 (bound %0d); channel 0 held s_axis %0d cycles in all, at most %0d at once from cycle %0d",
               waited,
               worst_wait,
               wait_bound,
               env.sources[source].watched_held,
               env.sources[source].longest_hold,
               env.sources[source].longest_hold_at
               ));
      if (waited == 0) env.fail("no message to a reachable tile was sent beside channel 0");

      // The others finish
      // Messages that the cut tile's own source started after the cut can
      // reach no other tile, so its sender drops them as toward an
      // unreachable tile.
      env.excluded_source[source] = 0;
      env.drain(top_config::watchdog);
      foreach (late[i])
        if (late[i].done || late[i].position != 0)
          env.fail($sformatf("%s reached the cut tile", late[i].describe()));
      begin
        int stranded = 0;
        foreach (env.scoreboard.all[i]) begin
          stream_msg message = env.scoreboard.all[i];
          if (message.source == target && message.must_drop) begin
            stranded++;
            if (message.done || message.position != 0)
              env.fail($sformatf("%s left the cut tile", message.describe()));
          end
        end
        env.note($sformatf(
                 "%0d messages of the cut tile started after the cut and were dropped", stranded));
      end
    endtask

    // Queue one batch to the cut tile on channel 0, and two messages on each
    // other channel of the source when asked
    function void late_batch(int source, int target, int reachable[CHANNELS], int unsigned size,
                             bit with_others, ref stream_msg late[$], ref stream_msg others[$]);
      for (int i = 0; i < size; i++)
      late.push_back(env.send(source, target, 0, $urandom_range(1, 40), 0));
      if (!with_others) return;
      for (int c = 1; c < CHANNELS; c++) begin
        others.push_back(env.send(source, reachable[c], c, $urandom_range(1, 40)));
        others.push_back(env.send(source, reachable[c], c, $urandom_range(1, 40)));
      end
    endfunction

    // Longest time from the send of the last packet of a channel that reaches
    // its receiver to the end of a message left open there, STREAM_TIMEOUT 0
    function int unsigned open_end_bound(bit [31:0] route_cfg, int unsigned sync_timeout);
      return drain_bound(route_cfg) + sync_timeout + drain_bound(route_cfg);
    endfunction

    // A message is half sent when its destination loses its last link
    // The corner tile first loses its north link, so its west link is the last
    // route. The channel sends nothing after the message, and the receiver
    // must end the open message on its own. Every packet that reaches the
    // receiver was sent before the cut, so the bound runs from the cut.
    task automatic decerr_end();
      int target = tile_of(MESH_X - 1, MESH_Y - 1);
      int source = tile_of(MESH_X - 3, MESH_Y - 1);
      int west = neighbor(target, WEST);
      int channel = 2;
      int unsigned length = 600;
      bit [31:0] route_cfg = top_config::short_bounds ? SHORT_ROUTE_CFG : ROUTE_CFG_RESET;
      int unsigned sync_timeout = top_config::short_bounds ? SYNC_TIMEOUT : 4096;
      int unsigned bound;
      int unsigned hold_bound;
      stream_msg message;
      longint cut_at;
      longint deadline;
      longint last_real = -1;
      bit [31:0] status;
      bit [31:0] value;
      bit [31:0] decerr_before;
      bit [31:0] notices_before;
      bit [31:0] timeout_before;
      env.shape(0, 100, 0);
      if (top_config::short_bounds) env.short_bounds(SYNC_TIMEOUT);
      bound = open_end_bound(route_cfg, sync_timeout);
      hold_bound = unreachable_hold_bound(route_cfg, sync_timeout);
      env.sources[source].watch_channel = channel;
      env.read_reg(source, REG_CNT_DECERR, decerr_before);
      env.read_reg(source, REG_STREAM_NOTICES + 12'(4 * channel), notices_before);
      env.read_reg(target, REG_CNT_TIMEOUT, timeout_before);

      // Leave the west link as the target's last route
      env.kill_link(target, NORTH);
      env.wait_mesh(400);
      env.read_reg(target, REG_FAULT_MAP, value);
      env.note($sformatf("target %0d FAULT_MAP %h with its north link dead", target, value));

      // Cut the last route once half the message is taken
      message  = env.send(source, target, channel, length, 10);
      deadline = tb_clock::mesh_cycle + 20000;
      while ((message.accepted < length / 2 || message.position == 0) &&
             tb_clock::mesh_cycle < deadline)
        env.wait_mesh(1);
      if (message.position == 0) begin
        env.fail("no beat of the message reached the target before the cut");
        return;
      end
      env.scoreboard.allow_loss(source, target);
      env.sources[source].watch_from = tb_clock::mesh_cycle;
      env.kill_link(target, WEST);
      cut_at = link_force::cut_cycle[target][WEST];
      if (link_force::cut_cycle[west][EAST] > cut_at) cut_at = link_force::cut_cycle[west][EAST];
      env.note($sformatf(
               "last route cut with %0d of %0d beats taken and %0d delivered",
               message.accepted,
               length,
               message.position
               ));

      // Wait for the end beat with the channel quiet
      while (!message.done && tb_clock::mesh_cycle < cut_at + bound + 4000) begin
        last_real = env.sinks[target].last_taken;
        env.wait_mesh(1);
      end
      env.note($sformatf(
               "last beat of the message %0d cycles after the cut, end beat at %0d, bound %0d",
               last_real - cut_at,
               message.done ? message.done_at - cut_at : -1,
               bound
               ));
      if (!message.done)
        env.fail($sformatf(
                 "the message is still open %0d cycles after the cut, bound %0d",
                 tb_clock::mesh_cycle - cut_at,
                 bound
                 ));
      else if (!message.end_added || !message.marked)
        env.fail("the message was not ended with the added beat (TKEEP 0, TLAST, TUSER)");
      else if (message.done_at - cut_at > bound)
        env.fail(
            $sformatf(
            "the end beat came %0d cycles after the cut, bound %0d", message.done_at - cut_at, bound
            ));

      // Check what the source saw
      env.wait_source(source, hold_bound + 2 * length);
      if (message.accepted != length)
        env.fail($sformatf(
                 "the source took %0d of %0d beats of the message", message.accepted, length));
      if (env.sources[source].watch_first >= 0) begin
        longint span = env.sources[source].watch_last - env.sources[source].watch_first;
        env.note($sformatf(
                 "channel %0d held s_axis from %0d to %0d cycles after the cut, bound %0d",
                 channel,
                 env.sources[source].watch_first - cut_at,
                 env.sources[source].watch_last - cut_at,
                 hold_bound
                 ));
        if (span > hold_bound)
          env.fail($sformatf(
                   "channel %0d held s_axis for %0d cycles after the cut, bound %0d",
                   channel,
                   span,
                   hold_bound
                   ));
      end

      // Wait for the count of the message, which can come with the channel's
      // first probe when a sync's notice marked the channel
      deadline = cut_at + hold_bound + drain_bound(route_cfg) + 500;
      do begin
        env.read_reg(source, REG_CNT_DECERR, value);
        if (value == decerr_before) env.wait_mesh(100);
      end while (value == decerr_before && tb_clock::mesh_cycle < deadline);
      env.stream_status(source, channel, status);
      env.note($sformatf(
               "source STREAM_STATUS%0d %h, CNT_DECERR %0d %0d cycles after the cut",
               channel,
               status,
               value - decerr_before,
               tb_clock::mesh_cycle - cut_at
               ));
      if (!status[0]) env.fail("channel not marked unreachable");
      env.read_reg(source, REG_STREAM_NOTICES + 12'(4 * channel), value);
      if (value == notices_before)
        env.fail($sformatf("source STREAM_NOTICES%0d did not count the notice", channel));
      env.read_reg(target, REG_CNT_TIMEOUT, value);
      env.note($sformatf("target CNT_TIMEOUT %0d", value - timeout_before));
      env.drain(5000);
      if (env.scoreboard.end_beats_added != 1)
        env.fail($sformatf("%0d end beats added, expected 1", env.scoreboard.end_beats_added));
      env.read_reg(source, REG_CNT_DECERR, value);
      if (value - decerr_before != 1)
        env.fail($sformatf(
                 "source CNT_DECERR rose by %0d for one message, expected 1", value - decerr_before
                 ));
    endtask

    // A segment sent without a credit finds no room at its receiver
    // The receiver is stalled with every place of the channel taken and one
    // segment open at the source. A tile reset of the source sends that
    // segment without a credit, just past the receiver's window. The receiver
    // must count the drop, skip the segment once the sink is released and end
    // its message with the added beat. Later rounds repeat it in the new epoch.
    task automatic uncredited_drop();
      int source = FAULT_SOURCE;
      int target = FAULT_TARGET;
      int channel = 1;
      int rounds = 1;
      int unsigned drain = drain_bound(
          top_config::short_bounds ? SHORT_ROUTE_CFG : ROUTE_CFG_RESET
      );
      int unsigned sync_timeout = top_config::short_bounds ? SYNC_TIMEOUT : 4096;
      bit [11:0] dropped_reg = REG_STREAM_DROPPED + 12'(4 * channel);
      bit [11:0] skipped_reg = REG_STREAM_SKIPPED + 12'(4 * channel);
      bit [31:0] dropped_before;
      bit [31:0] skipped_before;
      bit [31:0] timeout_before;
      bit [31:0] value;
      void'($value$plusargs("rounds=%d", rounds));
      env.shape(0, 100, 0);
      if (top_config::short_bounds) env.short_bounds(SYNC_TIMEOUT);
      env.excluded_source[source] = 1;
      env.excluded_target[target] = 1;
      env.read_reg(target, dropped_reg, dropped_before);
      env.read_reg(target, skipped_reg, skipped_before);
      env.read_reg(target, REG_CNT_TIMEOUT, timeout_before);
      for (int round = 0; round < rounds; round++) begin
        stream_msg cut;
        stream_msg after[$];
        longint unsigned taken_before;
        longint reset_at;
        longint deadline;
        bit [31:0] source_status;
        bit [31:0] target_status;
        bit [31:0] sent_before;
        bit [31:0] sent_after;
        bit [31:0] dropped;
        longint released;
        int delivered_before;
        int unsigned end_bound;
        int past_reader;
        bit timed_out;
        env.note($sformatf("round %0d of %0d", round + 1, rounds));

        // Fill the receiver with the sink stalled until s_axis holds
        env.sinks[target].stall = 1;
        cut = env.send(source, target, channel, 200, 10);
        do begin
          taken_before = env.sources[source].beats_taken;
          env.wait_mesh(1000);
        end while (env.sources[source].beats_taken != taken_before);
        env.stream_status(source, channel, source_status);
        env.stream_status(target, channel, target_status);
        env.read_reg(source, REG_STREAM_SENT + 12'(4 * channel), sent_before);
        past_reader = int'(8'(source_status[23:16] - target_status[31:24]));
        env.note($sformatf(
                 "source STREAM_STATUS%0d %h, target %h, %0d segments past the reader, %0d of 200 beats taken",
                 channel,
                 source_status,
                 target_status,
                 past_reader,
                 cut.accepted
                 ));
        if (source_status[12:8] != 0 || past_reader < CHANNEL_SEGMENTS ||
            past_reader > CHANNEL_SEGMENTS + 1)
          env.fail($sformatf(
                   "the receiver was not full: %0d credits held and %0d segments past its reader, expected 0 and %0d or %0d",
                   source_status[12:8],
                   past_reader,
                   CHANNEL_SEGMENTS,
                   CHANNEL_SEGMENTS + 1
                   ));

        // Reset the source with its segment open
        env.scoreboard.allow_loss(source, target);
        reset_at = tb_clock::mesh_cycle;
        env.vifs[source].rst_n = 1'b0;
        env.wait_mesh(30);
        @(negedge env.vifs[source].clk);
        env.vifs[source].rst_n = 1'b1;

        // Check that the open segment leaves without a credit and is dropped
        deadline = reset_at + 2000;
        do begin
          env.wait_mesh(50);
          env.read_reg(source, REG_STREAM_SENT + 12'(4 * channel), sent_after);
        end while (sent_after == sent_before && tb_clock::mesh_cycle < deadline);
        env.note($sformatf(
                 "source STREAM_SENT%0d rose by %0d %0d cycles after the reset",
                 channel,
                 sent_after - sent_before,
                 tb_clock::mesh_cycle - reset_at
                 ));
        if (sent_after - sent_before != 1)
          env.fail($sformatf(
                   "source sent %0d segments at its reset, expected the open one",
                   sent_after - sent_before
                   ));
        env.wait_mesh(drain);
        env.read_reg(target, dropped_reg, dropped);
        env.stream_status(target, channel, value);
        env.note($sformatf(
                 "target STREAM_DROPPED%0d %0d, STREAM_STATUS%0d %h",
                 channel,
                 dropped - dropped_before,
                 channel,
                 value
                 ));
        if (dropped - dropped_before != round + 1)
          env.fail($sformatf(
                   "target STREAM_DROPPED%0d %0d, expected %0d",
                   channel,
                   dropped - dropped_before,
                   round + 1
                   ));
        if (value[31:24] != target_status[31:24])
          env.fail("the receiver moved on while its sink was stalled");

        // Release the sink and wait for the end of the cut message
        // The dropped segment is the next to deliver once the buffered beats
        // are out. It is skipped one receive timeout later, and the added beat
        // follows the skip at once.
        env.sinks[target].stall = 0;
        released = tb_clock::mesh_cycle;
        delivered_before = cut.position;
        deadline = released + 2 * drain + sync_timeout + 2000;
        while (!cut.done && tb_clock::mesh_cycle < deadline) env.wait_mesh(16);
        end_bound = drain + 2 * (cut.position - delivered_before) + DELIVERY_SLACK;
        env.note($sformatf(
                 "%0d beats of the cut message delivered, ended %b with TUSER %b %0d cycles after the release, bound %0d",
                 cut.position,
                 cut.done,
                 cut.marked,
                 cut.done_at - released,
                 end_bound
                 ));
        if (!cut.done || !cut.marked || !cut.end_added)
          env.fail($sformatf(
                   "%s lost a dropped segment and was not ended with the added beat (TKEEP 0, TLAST, TUSER) within %0d cycles",
                   cut.describe(),
                   deadline - released
                   ));
        else if (cut.done_at - released > end_bound)
          env.fail($sformatf(
                   "%s was ended %0d cycles after the release, bound %0d from the receive timeout and the beats delivered",
                   cut.describe(),
                   cut.done_at - released,
                   end_bound
                   ));
        env.read_reg(target, skipped_reg, value);
        if (value - skipped_before != round + 1)
          env.fail($sformatf(
                   "target STREAM_SKIPPED%0d %0d, expected %0d",
                   channel,
                   value - skipped_before,
                   round + 1
                   ));
        env.read_reg(target, REG_CNT_TIMEOUT, value);
        if (value - timeout_before != round + 1)
          env.fail($sformatf(
                   "target CNT_TIMEOUT %0d, expected %0d", value - timeout_before, round + 1));

        // Send the next message, which must arrive whole
        after.push_back(env.send(source, target, channel, $urandom_range(1, 40), 10));
        env.wait_delivered(after, drain + 20000, timed_out);
        if (timed_out) env.fail("the message after the reset was not delivered");
        env.wait_mesh(500);
      end
      env.read_reg(target, dropped_reg, value);
      env.note(
          $sformatf(
          "target STREAM_DROPPED%0d %0d after %0d rounds", channel, value - dropped_before, rounds
          ));
      if (value - dropped_before != rounds)
        env.fail($sformatf(
                 "target STREAM_DROPPED%0d %0d at the end, expected %0d",
                 channel,
                 value - dropped_before,
                 rounds
                 ));
      env.drain(20000);
    endtask

    // Mesh reset in mid traffic
    task automatic mesh_reset();
      bit [31:0] rdata;
      bit slverr;
      bit aborted;
      env.shape(20, 70, 25);
      env.traffic(top_config::messages, 1);
      wait (env.scoreboard.messages_accepted >= NT * CHANNELS * top_config::messages / 3);
      env.note("mesh reset");
      env.mesh.rst_n = 1'b0;
      env.scoreboard.allow_loss(-1, -1);
      fork
        begin
          env.apbs[3].access(0, REG_TILE_INFO, '0, rdata, slverr, aborted);
          if (!slverr) env.fail("register read during the mesh reset completed without PSLVERR");
        end
      join_none
      env.wait_mesh(30);
      @(negedge env.mesh.clk);
      env.mesh.rst_n = 1'b1;
      link_force::forget_all();
      env.wait_mesh(40);
      env.scoreboard.allow_loss(-1, -1);
      env.drain(top_config::watchdog);
      env.check_counter_all(REG_CNT_TIMEOUT, "CNT_TIMEOUT", 0);
    endtask

    // One tile's reset in mid traffic
    // Every channel keeps one target, so a message cut at the reset is ended
    // at its receiver by the next message of the same channel.
    task automatic tile_reset();
      int tile = tile_of(1, 1);
      int shift = 3;
      longint asserted;
      longint released;
      longint first_delivery = -1;
      stream_msg after_reset[$];
      bit timed_out;
      int unsigned bound = top_config::short_bounds ? drain_bound(
          SHORT_ROUTE_CFG
      ) : drain_bound(
          ROUTE_CFG_RESET
      );
      env.shape(20, 70, 25);
      if (top_config::short_bounds) env.short_bounds(512);
      env.traffic(top_config::messages, shift);
      wait (env.scoreboard.messages_accepted >= NT * CHANNELS * top_config::messages / 3);
      env.note($sformatf("tile %0d reset", tile));
      asserted = tb_clock::mesh_cycle;
      env.vifs[tile].rst_n = 1'b0;
      env.scoreboard.allow_loss(tile, -1);
      env.scoreboard.allow_loss(-1, tile);
      env.wait_mesh(30);
      @(negedge env.vifs[tile].clk);
      env.vifs[tile].rst_n = 1'b1;
      released = tb_clock::mesh_cycle;

      // Give every sending channel of the tile one more message
      for (int c = 0; c < CHANNELS; c++)
        after_reset.push_back(env.send(tile, (tile + shift + c) % NT, c, $urandom_range(1, 30)));
      env.wait_mesh(100);
      env.scoreboard.allow_loss(-1, tile);
      wait (env.sources[tile].last_taken > released);
      env.note($sformatf(
               "tile %0d took its first beat %0d cycles after its reset",
               tile,
               env.sources[tile].last_taken - asserted
               ));
      env.wait_delivered(after_reset, top_config::watchdog, timed_out);

      // Check that the sender held its channels for the drain bound
      foreach (env.scoreboard.all[i]) begin
        stream_msg message = env.scoreboard.all[i];
        if (message.source != tile || message.first_accept <= asserted || message.first_delivery < 0)
          continue;
        if (first_delivery < 0 || message.first_delivery < first_delivery)
          first_delivery = message.first_delivery;
      end
      env.note($sformatf(
               "first message of tile %0d arrived %0d cycles after its reset, drain bound %0d",
               tile,
               first_delivery - asserted,
               bound
               ));
      if (first_delivery >= 0 && first_delivery - asserted < bound)
        env.fail($sformatf(
                 "tile %0d sent a segment %0d cycles after its reset, before the drain bound of %0d",
                 tile,
                 first_delivery - asserted,
                 bound
                 ));
      env.drain(top_config::watchdog);
    endtask

    // Throughput of one channel between neighbors and port-to-port latency
    task automatic perf();
      stream_msg probe[$];
      bit timed_out;
      longint unsigned beats;
      longint first;
      longint last;
      real per_cycle;
      env.shape(0, 100, 0);

      // Latency at zero load, single beats
      for (int hop = 0; hop < 2; hop++) begin
        int source = hop == 0 ? tile_of(1, 1) : tile_of(0, 0);
        int target = hop == 0 ? tile_of(2, 1) : tile_of(MESH_X - 1, MESH_Y - 1);
        longint total = 0;
        longint worst = 0;
        for (int i = 0; i < 4; i++) begin
          stream_msg message;
          probe.delete();
          message = env.send(source, target, 0, 1, 0);
          probe.push_back(message);
          env.wait_delivered(probe, 2000, timed_out);
          if (timed_out) begin
            env.fail("latency message not delivered");
            return;
          end
          total += message.first_delivery - message.first_accept;
          if (message.first_delivery - message.first_accept > worst)
            worst = message.first_delivery - message.first_accept;
          env.wait_mesh(100);
        end
        env.note($sformatf(
                 "latency tile %0d to %0d (%0d hops): mean %.1f, worst %0d mesh cycles from s_axis accept to m_axis accept",
                 source,
                 target,
                 hop == 0 ? 1 : MESH_X + MESH_Y - 2,
                 real'(total) / 4.0,
                 worst
                 ));
      end

      // Throughput of one channel
      probe.delete();
      for (int i = 0; i < 16; i++)
        probe.push_back(env.send(tile_of(1, 1), tile_of(2, 1), 3, 64, 0));
      env.wait_delivered(probe, 40000, timed_out);
      if (timed_out) env.fail("throughput burst not delivered");
      first = probe[0].first_delivery;
      last = probe[$].first_delivery;
      beats = 15 * 64;
      per_cycle = real'(beats) / real'(last - first);
      env.note($sformatf(
               "throughput tile %0d to %0d, one channel: %0d beats in %0d mesh cycles, %.3f beats per mesh cycle, %.3f per tile cycle, %.2f Gbit/s",
               tile_of(
                   1, 1
               ),
               tile_of(
                   2, 1
               ),
               beats,
               last - first,
               per_cycle,
               per_cycle * 2500.0 / 1876.0,
               per_cycle * 64.0 / 1.876
               ));
      env.drain(5000);
    endtask

`include "tb_top_axis_fault_tests.svh"
`include "tb_top_axis_burst_tests.svh"
  endclass

endpackage
