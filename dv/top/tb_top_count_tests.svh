// Tests of the error counters under load

  // One initiator keeps two single-beat reads and two single-beat writes
  // waiting at s_axi, each ending with an error, so that a B and an R
  // complete in the same tile cycle again and again. CNT_DECERR and
  // CNT_SLVERR must then equal the error completions seen at s_axi.
  class top_count_tests;
    top_env      env;
    string       name;
    int unsigned seed;
    int          source;
    int          target;
    bit          to_target;
    bit [7:0]    next_id[2];
    int          sent[2];
    bit          watching;
    int          completions;
    int          together;
    longint      last_completion;
    string       results[$];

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

    // Single-beat request outside the mesh, or into the SLVERR area of the target
    // IDs go round 0 to 255 on each channel, so no request waits behind an
    // earlier one on its ID.
    function axi_txn request(bit write);
      axi_txn txn = new();
      txn.write = write;
      txn.source = source;
      txn.id = next_id[write]++;
      txn.len = 0;
      txn.size = 3;
      txn.burst = BURST_INCR;
      txn.lock = 0;
      if (to_target) begin
        txn.addr = make_addr(tile_field(target), AREA_SLVERR, source, 0, (1 << ERROR_BIT) + 8 * $urandom_range(0, 255));
      end else begin
        bit [3:0] x = 4'($urandom_range(0, 15));
        bit [3:0] y = 4'($urandom_range(0, 15));
        if (MESH_Y < 16 && (MESH_X == 16 || chance(50))) y = 4'($urandom_range(MESH_Y, 15));
        else x = 4'($urandom_range(MESH_X, 15));
        txn.addr = make_addr({y, x}, AREA_DATA, source, $urandom_range(0, PAGES_PER_AREA - 1), 8 * $urandom_range(0, 511));
      end
      if (write) txn.fill_data();
      return txn;
    endfunction

    // Count completions at s_axi and the tile cycles with a B and a last R together
    task automatic watch_completions();
      tile_vif_t vif = env.vifs[source];
      forever begin
        bit b_done;
        bit r_done;
        @(posedge vif.clk);
        if (!watching) continue;
        b_done = vif.s_bvalid === 1'b1 && vif.s_bready === 1'b1;
        r_done = vif.s_rvalid === 1'b1 && vif.s_rready === 1'b1 && vif.s_rlast === 1'b1;
        if (b_done && r_done) together++;
        if (!b_done && !r_done) continue;
        last_completion = tb_clock::mesh_cycle;
        repeat (int'(b_done) + int'(r_done)) begin
          completions++;
          if (completions % 2000 == 0) env.note($sformatf("%0d completions, B and R together in %0d tile cycles",
                                                          completions, together));
          if (completions % 512 == 0 && to_target) env.scoreboard.forget_completed(source, target);
        end
      end
    endtask

    // Keep two reads and two writes waiting at s_axi until all are sent
    // The top-up runs just after the rising edge, once the master has taken
    // that edge's handshakes, so its next drive always finds one queued.
    task automatic keep_two_waiting(int per_channel);
      axi_master master = env.masters[source];
      sent = '{0, 0};
      while (sent[0] < per_channel || sent[1] < per_channel) begin
        @(posedge env.vifs[source].clk);
        #1;
        while (sent[0] < per_channel && master.ar_queue.size() + int'(master.ar_current != null) < 2) begin
          env.send(request(0));
          sent[0]++;
        end
        while (sent[1] < per_channel && master.aw_queue.size() + int'(master.aw_current != null) < 2) begin
          env.send(request(1));
          sent[1]++;
        end
      end
    endtask

    task automatic read_count(bit [11:0] addr, output bit [31:0] value);
      bit slverr;
      env.reg_access(source, 0, addr, 0, value, slverr);
      if (slverr) env.fail($sformatf("tile %0d register read of %h got PSLVERR", source, addr));
    endtask

    // One phase of error completions, then the counters checked against them
    task automatic error_phase(bit [1:0] resp, int per_channel);
      string counter = resp == DECERR ? "CNT_DECERR" : "CNT_SLVERR";
      int earlier[4] = env.scoreboard.resp_count;
      int responses[4];
      bit [31:0] decerrs;
      bit [31:0] slverrs;
      bit [31:0] timeouts;
      longint start = tb_clock::mesh_cycle;
      int expected;
      int seen;

      // Send the requests
      to_target = resp == SLVERR;
      completions = 0;
      together = 0;
      watching = 1;
      env.note($sformatf("%s phase: %0d reads and %0d writes from tile %0d %s", resp_name(resp), per_channel,
                         per_channel, source, resp == DECERR ? "outside the mesh" :
                         $sformatf("to the SLVERR area of tile %0d", target)));
      keep_two_waiting(per_channel);
      env.wait_quiet($sformatf("%s phase", resp_name(resp)));
      watching = 0;

      // Read the counters 200 mesh cycles after the last completion
      while (tb_clock::mesh_cycle < last_completion + 200) env.wait_mesh(1);
      read_count(REG_CNT_DECERR, decerrs);
      read_count(REG_CNT_SLVERR, slverrs);
      read_count(REG_CNT_TIMEOUT, timeouts);

      // Check every response code and the counts
      foreach (responses[r]) responses[r] = env.scoreboard.resp_count[r] - earlier[r];
      expected = responses[resp];
      seen = resp == DECERR ? decerrs : slverrs;
      if (completions != 2 * per_channel) begin
        report_case(last_completion, $sformatf("%s phase completions at s_axi", resp_name(resp)),
                    $sformatf("%0d", 2 * per_channel), $sformatf("%0d", completions));
      end
      if (responses[resp] != 2 * per_channel) begin
        report_case(last_completion, $sformatf("%s phase responses", resp_name(resp)),
                    $sformatf("%0d %s", 2 * per_channel, resp_name(resp)),
                    $sformatf("OKAY %0d, EXOKAY %0d, SLVERR %0d, DECERR %0d", responses[0], responses[1],
                              responses[2], responses[3]));
      end
      if (seen != expected) begin
        report_case(tb_clock::mesh_cycle, $sformatf("tile %0d %s after %s completions", source, counter,
                                                      resp_name(resp)),
                    $sformatf("%0d", expected), $sformatf("%0d", seen));
      end
      if ((resp == DECERR ? slverrs : decerrs) != 0) begin
        report_case(tb_clock::mesh_cycle, $sformatf("tile %0d %s in the %s phase", source,
                                                    resp == DECERR ? "CNT_SLVERR" : "CNT_DECERR", resp_name(resp)),
                    "0", $sformatf("%0d", resp == DECERR ? slverrs : decerrs));
      end
      if (timeouts != 0) report_case(tb_clock::mesh_cycle, $sformatf("tile %0d CNT_TIMEOUT", source), "0",
                                     $sformatf("%0d", timeouts));
      env.note($sformatf("%s phase: %0d completions in %0d mesh cycles, last at cycle %0d, B and R together in %0d tile cycles, %s %0d of %0d",
                         resp_name(resp), completions, last_completion - start, last_completion, together, counter,
                         seen, expected));
      results.push_back($sformatf("%s expected %0d seen %0d (B and R together %0d)", counter, expected, seen,
                                  together));
    endtask

    // CNT_DECERR under DECERR from the NI, then CNT_SLVERR under SLVERR from a neighbor's slave
    // +slverr_transactions sets a shorter SLVERR phase. Through the network of
    // the 2 x 2 build the SLVERR completions come far slower than the DECERR ones.
    task automatic error_count_burst(int per_channel);
      int neighbors[$];
      int slverr_per_channel = per_channel;
      void'($value$plusargs("slverr_transactions=%d", slverr_per_channel));
      env.reset_all();
      env.full_speed_ports();
      source = $urandom_range(0, NT - 1);
      for (int direction = 0; direction < 4; direction++) begin
        if (env.model.neighbor_of(source, direction) >= 0) neighbors.push_back(env.model.neighbor_of(source, direction));
      end
      env.masters[source].w_may_lead = 0;
      fork
        watch_completions();
      join_none

      // Count DECERR from the NI
      error_phase(DECERR, per_channel);

      // Clear both counters between the phases
      env.reg_write(source, REG_CNT_CLEAR, 32'h60);
      env.reg_check(source, REG_CNT_DECERR, 0, "CNT_DECERR after CNT_CLEAR");
      env.reg_check(source, REG_CNT_SLVERR, 0, "CNT_SLVERR after CNT_CLEAR");

      // Count SLVERR from the target's slave
      target = neighbors[$urandom_range(0, neighbors.size() - 1)];
      error_phase(SLVERR, slverr_per_channel);

      $display("SUMMARY top_%s seed %0d tile %0d: %s; %s", name, seed, source, results[0], results[1]);
    endtask
  endclass
