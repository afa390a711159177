// Stream top testbench environment

package tb_top_axis_env_pkg;
  import tb_top_axis_pkg::*;
  import tb_top_axis_agent_pkg::*;

  typedef virtual tb_top_axis_mesh_if #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y)
  ) mesh_vif_t;

  // Probe TTL 32 and backoff limit 8, which make the drain bound 751 cycles on 4 x 4
  localparam bit [31:0] SHORT_ROUTE_CFG = 32'h0008_2620;

  localparam bit [31:0] ROUTE_CFG_RESET = 32'h0040_2680;

  // Drain bound on this mesh for a ROUTE_CFG value
  function automatic int unsigned drain_bound(bit [31:0] route_cfg);
    return 4 * (MESH_X + MESH_Y - 2) + route_cfg[7:0] * (route_cfg[23:16] + 12) + 87;
  endfunction

  // DECERR bound on this mesh for a ROUTE_CFG value
  function automatic int unsigned decerr_bound(bit [31:0] route_cfg);
    return 8 * (MESH_X + MESH_Y - 2) + 28 * route_cfg[7:0] + 2 * route_cfg[23:16] + 16;
  endfunction

  // Settings from plusargs
  class top_config;
    static int unsigned messages     = 12;
    static longint      watchdog     = 200000;
    static bit          short_bounds = 0;
  endclass

  // Agents, model and the steps every test uses
  class top_env;
    string            name;
    tile_vif_t        vifs            [NT];
    mesh_vif_t        mesh;
    stream_scoreboard scoreboard;
    stream_source     sources         [NT];
    stream_sink       sinks           [NT];
    apb_master        apbs            [NT];
    int               errors;

    // Sending tile that holds each receiving tile and TID
    int               owner           [NT] [CHANNELS];
    int unsigned      next_index      [NT] [CHANNELS];
    int               channel_messages[NT] [CHANNELS];
    bit               excluded_source [NT];
    bit               excluded_target [NT];
    int unsigned      retarget_margin                  = 300;
    int               active_channels;
    int unsigned      sync_timeout                     = 4096;

    // Fuses held through every mesh reset
    bit [NT-1:0] fuse_tile_dead;
    bit [(MESH_X-1)*MESH_Y-1:0] fuse_link_dead_h;
    bit [MESH_X*(MESH_Y-1)-1:0] fuse_link_dead_v;

    function new(string name, tile_vif_t vifs[NT], mesh_vif_t mesh);
      this.name  = name;
      this.vifs  = vifs;
      this.mesh  = mesh;
      scoreboard = new();
      for (int t = 0; t < NT; t++) begin
        sources[t] = new(t, vifs[t], scoreboard);
        sinks[t] = new(t, vifs[t], scoreboard);
        apbs[t] = new(t, vifs[t]);
        for (int c = 0; c < CHANNELS; c++) owner[t][c] = -1;
      end
    endfunction

    function void fail(string text);
      errors++;
      $error("[%0d] %s: %s", tb_clock::mesh_cycle, name, text);
    endfunction

    function void note(string text);
      $display("[%0d] %s: %s", tb_clock::mesh_cycle, name, text);
    endfunction

    task automatic wait_mesh(longint cycles);
      repeat (cycles) @(posedge mesh.clk);
    endtask

    // Start the agents and the cycle watchdog
    task automatic start();
      for (int t = 0; t < NT; t++) begin
        automatic int tile = t;
        vifs[tile].psel = 1'b0;
        vifs[tile].penable = 1'b0;
        vifs[tile].pwrite = 1'b0;
        vifs[tile].paddr = '0;
        vifs[tile].pwdata = '0;
        fork
          sources[tile].run();
          sinks[tile].run();
        join_none
      end
      fork
        begin
          wait (tb_clock::mesh_cycle >= top_config::watchdog);
          $display("%s", scoreboard.summary());
          scoreboard.report_open();
          for (int t = 0; t < NT; t++) begin
            if (sources[t].waiting() != 0)
              $display(
                  "[%0d] tile %0d: %0d messages still waiting at s_axis",
                  tb_clock::mesh_cycle,
                  t,
                  sources[t].waiting()
              );
          end
          $display("[%0d] %s: %0d channels still sending", tb_clock::mesh_cycle, name,
                   active_channels);
          $fatal(1, "FAIL top_axis_%s: watchdog at mesh cycle %0d, %0d messages still open, seed %0d",
                 name, tb_clock::mesh_cycle, scoreboard.open_count(), tb_clock::seed);
        end
      join_none
    endtask

    // Bring both domains out of reset with the chosen fuses, none by default
    task automatic power_on();
      mesh.fuse_tile_dead = fuse_tile_dead;
      mesh.fuse_link_dead_h = fuse_link_dead_h;
      mesh.fuse_link_dead_v = fuse_link_dead_v;
      mesh.rst_n = 1'b0;
      for (int t = 0; t < NT; t++) vifs[t].rst_n = 1'b0;
      wait_mesh(20);
      @(negedge mesh.clk);
      mesh.rst_n = 1'b1;
      for (int t = 0; t < NT; t++) vifs[t].rst_n = 1'b1;
      wait_mesh(40);
      note("out of reset");
    endtask

    // Register access with its result checked
    task automatic write_reg(int tile, bit [11:0] addr, bit [31:0] value);
      bit [31:0] rdata;
      bit slverr;
      bit aborted;
      apbs[tile].access(1, addr, value, rdata, slverr, aborted);
      if (slverr || aborted)
        fail($sformatf("tile %0d write of %h to %h failed", tile, value, addr));
    endtask

    task automatic read_reg(int tile, bit [11:0] addr, output bit [31:0] value);
      bit slverr;
      bit aborted;
      apbs[tile].access(0, addr, '0, value, slverr, aborted);
      if (slverr || aborted) fail($sformatf("tile %0d read of %h failed", tile, addr));
    endtask

    function int unsigned random_length();
      int unsigned pick = $urandom_range(0, 99);
      if (pick < 25) return 1;
      if (pick < 60) return $urandom_range(2, 12);
      if (pick < 90) return $urandom_range(13, 48);
      return $urandom_range(49, 160);
    endfunction

    // Queue one message at its source
    function stream_msg send(int source, int target, int channel, int unsigned length,
                             int unsigned partial_keep_percent = 10);
      stream_msg message = new(source, target, channel, next_index[source][channel]++);
      message.fill(length, partial_keep_percent);
      sources[source].queue(message);
      return message;
    endfunction

    // Wait until every message of a list is delivered or given up
    task automatic wait_delivered(stream_msg messages[$], longint limit, output bit timed_out);
      longint deadline = tb_clock::mesh_cycle + limit;
      timed_out = 0;
      forever begin
        bit open = 0;
        foreach (messages[i]) begin
          if (!messages[i].done && !messages[i].lost && !messages[i].may_lose) open = 1;
        end
        if (!open) return;
        if (tb_clock::mesh_cycle >= deadline) begin
          timed_out = 1;
          return;
        end
        wait_mesh(16);
      end
    endtask

    // One channel sends bursts, each to a receiving tile whose TID is free
    // The target changes only after the burst is delivered and its credits
    // have had time to return.
    task automatic run_channel(int source, int channel, int messages, int fixed_target = -1,
                               int unsigned burst_max = 4);
      int sent = 0;
      active_channels++;
      while (sent < messages && !excluded_source[source]) begin
        int choices[$];
        int target;
        int burst;
        stream_msg burst_messages[$];
        bit timed_out;
        if (fixed_target >= 0) begin
          if (owner[fixed_target][channel] < 0 || owner[fixed_target][channel] == source)
            choices.push_back(fixed_target);
        end else begin
          for (int t = 0; t < NT; t++) begin
            if (excluded_target[t]) continue;
            if (t == source && !chance(20)) continue;
            if (owner[t][channel] < 0) choices.push_back(t);
          end
        end
        if (choices.size() == 0) begin
          wait_mesh($urandom_range(20, 60));
          continue;
        end
        target = choices[$urandom_range(0, choices.size()-1)];
        owner[target][channel] = source;
        burst = $urandom_range(1, burst_max);
        if (burst > messages - sent) burst = messages - sent;
        for (int i = 0; i < burst; i++) begin
          burst_messages.push_back(send(source, target, channel, random_length()));
          sent++;
        end
        wait_delivered(burst_messages, top_config::watchdog, timed_out);
        if (fixed_target < 0) wait_mesh(retarget_margin);
        owner[target][channel] = -1;
      end
      channel_messages[source][channel] = sent;
      active_channels--;
    endtask

    // Every channel of every tile sends until its share is queued and delivered
    task automatic traffic(int messages, int fixed_shift = -1);
      for (int s = 0; s < NT; s++) begin
        for (int c = 0; c < CHANNELS; c++) begin
          automatic int source = s;
          automatic int channel = c;
          automatic int target = fixed_shift < 0 ? -1 : (s + fixed_shift + c) % NT;
          fork
            run_channel(source, channel, messages, target);
          join_none
        end
      end
    endtask

    // Wait until the sources are empty and the model owes nothing
    task automatic drain(longint limit);
      longint deadline = tb_clock::mesh_cycle + limit;
      forever begin
        int waiting = 0;
        for (int t = 0; t < NT; t++) waiting += sources[t].waiting();
        if (waiting == 0 && active_channels == 0 && scoreboard.owed() == 0) break;
        if (tb_clock::mesh_cycle >= deadline) begin
          fail($sformatf(
               "not drained after %0d cycles: %0d messages waiting at sources, %0d channels sending, %0d owed",
               limit,
               waiting,
               active_channels,
               scoreboard.owed()
               ));
          break;
        end
        wait_mesh(32);
      end
      wait_mesh(200);
    endtask

    // Wait until no source has messages left
    task automatic wait_sources(longint limit);
      longint deadline = tb_clock::mesh_cycle + limit;
      forever begin
        int waiting = 0;
        for (int t = 0; t < NT; t++) waiting += sources[t].waiting();
        if (waiting == 0 && active_channels == 0) return;
        if (tb_clock::mesh_cycle >= deadline) begin
          fail($sformatf("%0d messages still waiting at sources after %0d cycles", waiting, limit));
          return;
        end
        wait_mesh(32);
      end
    endtask

    // Set every source and sink to one traffic shape
    function void shape(int unsigned gap_percent, int unsigned ready_percent,
                        int unsigned interleave_percent);
      for (int t = 0; t < NT; t++) begin
        sources[t].gap_percent = gap_percent;
        sources[t].interleave_percent = interleave_percent;
        sinks[t].ready_percent = ready_percent;
      end
    endfunction

    // Check a counter of every tile against an expected value
    task automatic check_counter_all(bit [11:0] addr, string counter, int unsigned expected);
      for (int t = 0; t < NT; t++) begin
        bit [31:0] value;
        read_reg(t, addr, value);
        if (value != expected)
          fail($sformatf("tile %0d %s is %0d, expected %0d", t, counter, value, expected));
      end
    endtask

    task automatic stream_status(int tile, int channel, output bit [31:0] value);
      read_reg(tile, REG_STREAM_STATUS + 12'(4 * channel), value);
    endtask

    // Kill a link in both directions by holding each receiver's valid low
    // Each side then dies by heartbeat loss.
    task automatic kill_link(int tile, int index);
      longint deadline = tb_clock::mesh_cycle + 1000;
      link_force::kill_link(tile, index);
      while (!link_force::killed(tile, index) && tb_clock::mesh_cycle < deadline) wait_mesh(1);
      if (!link_force::killed(tile, index))
        fail($sformatf(
             "link of tile %0d port %0d carried no word to cut in 1000 cycles", tile, index));
    endtask

    // Wait until one source has taken every message queued at it
    task automatic wait_source(int tile, longint limit);
      longint deadline = tb_clock::mesh_cycle + limit;
      while (sources[tile].waiting() != 0 && tb_clock::mesh_cycle < deadline) wait_mesh(8);
      if (sources[tile].waiting() != 0)
        fail($sformatf(
             "tile %0d still has %0d messages waiting after %0d cycles",
             tile,
             sources[tile].waiting(),
             limit
             ));
    endtask

    // Shorten the probe budgets, and with them the drain bound, on every tile
    task automatic short_bounds(int unsigned sync_timeout);
      for (int t = 0; t < NT; t++) begin
        write_reg(t, REG_ROUTE_CFG, SHORT_ROUTE_CFG);
        write_reg(t, REG_NI_TIMEOUT, sync_timeout);
      end
      this.sync_timeout = sync_timeout;
      note($sformatf("ROUTE_CFG %h and NI_TIMEOUT %0d on every tile", SHORT_ROUTE_CFG, sync_timeout
           ));
    endtask

    // Final model checks and verdict counts
    function int finish();
      scoreboard.final_check();
      note(scoreboard.summary());
      return errors + scoreboard.errors + tb_clock::assertion_errors;
    endfunction
  endclass

endpackage
