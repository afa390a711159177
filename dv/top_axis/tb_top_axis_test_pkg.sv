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
    task automatic dest_cut();
      int target = tile_of(1, 2);
      int source = tile_of(3, 0);
      int unsigned count = 12;
      longint cut_at;
      longint sent_at;
      bit [31:0] value;
      bit [31:0] status;
      bit [31:0] decerr_before;
      stream_msg late[$];
      env.shape(10, 80, 0);
      if (top_config::short_bounds) env.short_bounds(512);
      env.scoreboard.open_end_allowed = 1;
      env.excluded_source[source] = 1;
      for (int c = 0; c < CHANNELS; c++) env.owner[target][c] = source;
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
      env.read_reg(target, REG_FAULT_MAP, value);
      env.note($sformatf("target FAULT_MAP %h", value));

      // Messages to it are taken and dropped
      env.read_reg(source, REG_CNT_DECERR, decerr_before);
      sent_at = tb_clock::mesh_cycle;
      for (int i = 0; i < count; i++)
        late.push_back(env.send(source, target, 0, $urandom_range(1, 40), 0));
      env.wait_sources(20000);
      env.note(
          $sformatf(
          "%0d messages to the cut tile taken in %0d cycles", count, tb_clock::mesh_cycle - sent_at
          ));
      env.wait_mesh(2000);
      env.read_reg(source, REG_CNT_DECERR, value);
      env.stream_status(source, 0, status);
      env.note($sformatf("source CNT_DECERR %0d, STREAM_STATUS0 %h", value - decerr_before, status
               ));
      if (value - decerr_before < count || value - decerr_before > count + CHANNEL_SEGMENTS - 1 + (tb_clock::mesh_cycle - sent_at) / env.sync_timeout + 1)
        env.fail($sformatf(
                 "source counted %0d DECERR for %0d messages", value - decerr_before, count));
      if (!status[0]) env.fail("channel not marked unreachable");

      // The others finish
      env.excluded_source[source] = 0;
      env.drain(top_config::watchdog);
      foreach (late[i])
        if (late[i].done || late[i].position != 0)
          env.fail($sformatf("%s reached the cut tile", late[i].describe()));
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
  endclass

endpackage
