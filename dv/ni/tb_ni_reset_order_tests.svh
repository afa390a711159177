// NI reset order and crossing tests

  // Count the requests open at one target port, by ID
  int target_open[NT][bit [5:0]];

  for (genvar t = 0; t < NT; t++) begin : g_target_open
    always @(posedge clk_tile[t]) begin
      if (!rst_tile_n[t]) begin
        target_open[t].delete();
      end else begin
        if (tgt_vifs[t] != null) begin
          if (tgt_vifs[t].awvalid && tgt_vifs[t].awready) begin
            target_open[t][tgt_vifs[t].awid]++;
          end
          if (tgt_vifs[t].arvalid && tgt_vifs[t].arready) begin
            target_open[t][tgt_vifs[t].arid]++;
          end
          if (tgt_vifs[t].bvalid && tgt_vifs[t].bready) begin
            target_open[t][tgt_vifs[t].bid]--;
          end
          if (tgt_vifs[t].rvalid && tgt_vifs[t].rready && tgt_vifs[t].rlast) begin
            target_open[t][tgt_vifs[t].rid]--;
          end
        end
      end
    end
  end

  // Watch one target port for a request raised while an older one is open
  // The requests open when the target's mesh side goes down are the old ones.
  // Every request taken after that must wait until all of them have finished.
  task automatic watch_target_order(int t, ref bit stop);
    int old_open[bit [5:0]];
    int raised;
    logic mesh_up_q;
    raised = 0;
    mesh_up_q = 1'b1;
    while (!stop) begin
      @(posedge clk_tile[t]);
      if (mesh_up_q && !ni_mesh_up(t)) begin
        old_open = target_open[t];
        foreach (old_open[id]) begin
          if (old_open[id] != 0) begin
            $display("[%0d] tile %0d: ID %0h open on m_axi at the mesh reset", mesh_cycle, t, id);
          end
        end
      end
      mesh_up_q = ni_mesh_up(t);
      if (tgt_vifs[t].bvalid && tgt_vifs[t].bready && old_open.exists(tgt_vifs[t].bid) &&
          old_open[tgt_vifs[t].bid] > 0) begin
        old_open[tgt_vifs[t].bid]--;
      end
      if (tgt_vifs[t].rvalid && tgt_vifs[t].rready && tgt_vifs[t].rlast &&
          old_open.exists(tgt_vifs[t].rid) && old_open[tgt_vifs[t].rid] > 0) begin
        old_open[tgt_vifs[t].rid]--;
      end
      if ((tgt_vifs[t].awvalid && tgt_vifs[t].awready) ||
          (tgt_vifs[t].arvalid && tgt_vifs[t].arready)) begin
        foreach (old_open[id]) begin
          if (old_open[id] > 0) begin
            board.fail($sformatf(
                       "[%0d] tile %0d: request raised on m_axi while ID %0h from before the mesh reset is open",
                       mesh_cycle, t, id));
            break;
          end
        end
      end
    end
  endtask

  function automatic bit ni_mesh_up(int t);
    case (t)
      0: return g_tile[0].u_ni.mesh_up;
      1: return g_tile[1].u_ni.mesh_up;
      2: return g_tile[2].u_ni.mesh_up;
      default: return g_tile[3].u_ni.mesh_up;
    endcase
  endfunction

  // Tell whether a master still offers a request's address
  function automatic bit queued(int master, ni_txn txn);
    foreach (masters[master].aw_queue[i]) begin
      if (masters[master].aw_queue[i] == txn) begin
        return 1'b1;
      end
    end
    foreach (masters[master].ar_queue[i]) begin
      if (masters[master].ar_queue[i] == txn) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // A write held at its slave over a mesh reset, then a write with its AWID
  task automatic mesh_reset_order(int rounds);
    ni_txn first;
    ni_txn second;
    ni_txn check;
    bit stop;
    int line;
    stop = 1'b0;
    set_quick_config();
    fork
      watch_target_order(1, stop);
    join_none
    for (int round = 0; round < rounds; round++) begin
      line = 1 + round % 8;
      $display("[%0d] round %0d: write to line %0d held at the slave of tile 1", mesh_cycle, round,
               line);
      slaves[1].hold_line[line] = 750;
      first = fixed_txn(0, 1'b1, 1, line, 8'h05, 8'd3);
      first.allowed = ALLOW_SLVERR;
      masters[0].issue(first);
      while (!tgt_vifs[1].awvalid) begin
        @(posedge clk_mesh);
      end
      repeat ($urandom_range(200, 20)) @(posedge clk_mesh);
      mesh_reset($urandom_range(10, 2));
      wait_txn(first, 5000);
      if (first.resp_seen != RESP_SLVERR) begin
        board.fail($sformatf("round %0d: held write ended with response %0d, expected SLVERR",
                             round, first.resp_seen));
      end

      // Write the line again, the slave answers at once
      second = fixed_txn(0, 1'b1, 1, line, 8'h05, 8'd3);
      masters[0].issue(second);
      wait_txn(second, 5000);
      check_okay(second, "write after the mesh reset");

      // Read back once the held write has surely finished at the slave
      repeat (1200) @(posedge clk_mesh);
      check = fixed_txn(0, 1'b0, 1, line, 8'h06, 8'd3);
      masters[0].issue(check);
      wait_txn(check, 5000);
      check_okay(check, "read back");
      wait_idle(5000);
    end
    stop = 1'b1;
    report("writes held over a mesh reset");
  endtask

  // Requests queued at the initiator over a mesh reset
  // Same-ID requests queue behind a request that the slave holds, so the
  // address FIFOs and stages hold requests when the reset comes. Two more
  // requests are offered close to the reset.
  task automatic mesh_reset_queue(int rounds);
    ni_txn round_txns[$];
    ni_txn txn;
    ni_txn taken[$];
    int ar_mark;
    int aw_mark;
    int lead;
    bit stop;
    stop = 1'b0;
    set_quick_config();
    fork
      watch_target_order(1, stop);
    join_none
    for (int round = 0; round < rounds; round++) begin
      lead = $urandom_range(20) - 8;
      $display("[%0d] round %0d: requests queued behind held ones, two more %0d cycles ahead of the reset",
               mesh_cycle, round, lead);
      round_txns.delete();
      slaves[1].hold_line[1] = 600;
      slaves[1].hold_line[5] = 600;
      for (int i = 0; i < 3; i++) begin
        round_txns.push_back(fixed_txn(0, 1'b0, 1, 1 + i, 8'h09, 8'd1));
      end
      for (int i = 0; i < 4; i++) begin
        round_txns.push_back(fixed_txn(0, 1'b1, 1, 5 + i, 8'h07, 8'($urandom_range(7))));
      end
      foreach (round_txns[i]) begin
        masters[0].issue(round_txns[i]);
      end
      while (slaves[1].ar_log.size() == 0 || slaves[1].aw_log.size() == 0 ||
             int'(slaves[1].ar_log[$][LINE_LSB+:8]) != 1 ||
             int'(slaves[1].aw_log[$][LINE_LSB+:8]) != 5) begin
        @(posedge clk_mesh);
      end
      repeat ($urandom_range(40, 10)) @(posedge clk_mesh);

      // Offer two more close to the reset, before or after its assertion
      round_txns.push_back(fixed_txn(0, 1'b1, 1, 10, 8'h0A, 8'd0));
      round_txns.push_back(fixed_txn(0, 1'b0, 1, 11, 8'h0B, 8'd0));
      if (lead < 0) begin
        fork
          mesh_reset($urandom_range(10, 1));
        join_none
        repeat (-lead) @(posedge clk_mesh);
      end
      masters[0].issue(round_txns[$-1]);
      masters[0].issue(round_txns[$]);
      if (lead >= 0) begin
        repeat (lead) @(posedge clk_mesh);
        fork
          mesh_reset($urandom_range(10, 1));
        join_none
      end

      // Note the requests the initiator took before its mesh side went down
      while (ni_mesh_up(0)) begin
        @(posedge clk_tile[0]);
      end
      ar_mark = slaves[1].ar_log.size();
      aw_mark = slaves[1].aw_log.size();
      taken.delete();
      foreach (round_txns[i]) begin
        if (!round_txns[i].done && !queued(0, round_txns[i])) begin
          taken.push_back(round_txns[i]);
        end
      end
      $display("[%0d] round %0d: %0d requests open at the mesh reset", mesh_cycle, round,
               taken.size());
      wait_idle(10000);

      // Issue none of them after the reset, and end each with SLVERR
      for (int i = ar_mark; i < slaves[1].ar_log.size(); i++) begin
        foreach (taken[j]) begin
          if (!taken[j].write && taken[j].addr == slaves[1].ar_log[i]) begin
            board.fail($sformatf("round %0d: read of line %0d taken before the mesh reset reached the slave after it",
                                 round, taken[j].line));
          end
        end
      end
      for (int i = aw_mark; i < slaves[1].aw_log.size(); i++) begin
        foreach (taken[j]) begin
          if (taken[j].write && taken[j].addr == slaves[1].aw_log[i]) begin
            board.fail($sformatf("round %0d: write of line %0d taken before the mesh reset reached the slave after it",
                                 round, taken[j].line));
          end
        end
      end
      foreach (taken[j]) begin
        if (taken[j].resp_seen != RESP_SLVERR) begin
          board.fail($sformatf("round %0d: %s of line %0d open at the mesh reset ended with response %0d",
                               round, taken[j].write ? "write" : "read", taken[j].line,
                               taken[j].resp_seen));
        end
      end

      // Let the held requests finish at the slave
      repeat (1000) @(posedge clk_mesh);
    end
    stop = 1'b1;
    report("requests queued over a mesh reset");
  endtask

  // Writes whose W beats are held back over mesh resets
  ni_txn held_writes[$];
  int held_round;
  bit held_watch;

  // Flag a held write that reaches a slave after the first mesh reset
  for (genvar t = 0; t < NT; t++) begin : g_held_watch
    always @(posedge clk_tile[t]) begin
      if (held_watch && rst_tile_n[t] && tgt_vifs[t].awvalid && tgt_vifs[t].awready) begin
        foreach (held_writes[i]) begin
          if (tgt_vifs[t].awaddr == held_writes[i].addr) begin
            board.fail($sformatf(
                       "[%0d] round %0d: write of line %0d ID %0h reached the slave of tile %0d after the mesh resets",
                       mesh_cycle, held_round, held_writes[i].line, held_writes[i].id, t));
          end
        end
      end
    end
  end

  // Writes taken at s_axi, then several mesh resets before their W beats
  // The writes leave the master's W queue as they are issued and go back in
  // AW order once the resets are over. Rounds start with 4 and 8 resets, then
  // take the other counts up to 9 in random order.
  task automatic mesh_resets_before_w(int rounds);
    int resets[$];
    int others[$];
    bit [7:0] ids[$];
    bit [7:0] id;
    ni_txn txn;
    ni_txn check;
    longint start;
    int dst;
    int base;
    int writes;
    set_quick_config();

    // Choose the reset count of every round
    resets = '{4, 8};
    others = '{1, 2, 3, 5, 6, 7, 9};
    others.shuffle();
    foreach (others[i]) resets.push_back(others[i]);
    while (resets.size() < rounds) begin
      resets.push_back($urandom_range(9, 1));
    end

    for (int round = 0; round < rounds; round++) begin
      dst = $urandom_range(NT - 1, 1);
      base = 16 + 4 * (round % 56);
      writes = $urandom_range(3, 2);
      held_round = round;
      held_writes.delete();
      ids.delete();
      while (ids.size() < writes) begin
        id = 8'($urandom);
        if (!(id inside {ids})) ids.push_back(id);
      end

      // Issue the writes without their W beats
      foreach (ids[i]) begin
        txn = fixed_txn(0, 1'b1, dst, base + i, ids[i], 8'($urandom_range(7)));
        txn.allowed = ALLOW_SLVERR;
        masters[0].issue(txn);
        void'(masters[0].w_queue.pop_back());
        held_writes.push_back(txn);
      end
      start = mesh_cycle;
      foreach (held_writes[i]) begin
        while (queued(0, held_writes[i])) begin
          @(posedge clk_mesh);
          check_setup(start, "AW handshakes of the held writes");
        end
      end
      $display("[%0d] round %0d: %0d writes to tile %0d taken without W, mesh reset count %0d",
               mesh_cycle, round, writes, dst, resets[round]);
      repeat ($urandom_range(40, 5)) @(posedge clk_mesh);

      // Reset the mesh several times, each time letting both sides see it up again
      held_watch = 1'b1;
      for (int n = 0; n < resets[round]; n++) begin
        mesh_reset($urandom_range(10, 2));
        repeat (300) @(posedge clk_mesh);
      end
      foreach (held_writes[i]) begin
        if (held_writes[i].done) begin
          board.fail($sformatf("[%0d] round %0d: write of line %0d ended before its W beats",
                               mesh_cycle, round, held_writes[i].line));
        end
      end

      // Give the W beats in AW order
      $display("[%0d] round %0d: W beats of the held writes given", mesh_cycle, round);
      foreach (held_writes[i]) begin
        masters[0].w_queue.push_back(held_writes[i]);
      end
      start = mesh_cycle;
      while (masters[0].w_queue.size() != 0) begin
        @(posedge clk_mesh);
        if (mesh_cycle - start > SETUP_LIMIT) begin
          $fatal(1, "[%0d] round %0d: %0d held writes still wait for their W beats to be taken",
                 mesh_cycle, round, masters[0].w_queue.size());
        end
      end

      // Check that every held write ended with SLVERR
      foreach (held_writes[i]) begin
        wait_txn(held_writes[i], 5000);
        $display("[%0d] round %0d: write of line %0d ID %0h ended with response %0d", mesh_cycle,
                 round, held_writes[i].line, held_writes[i].id, held_writes[i].resp_seen);
        if (held_writes[i].resp_seen != RESP_SLVERR) begin
          board.fail($sformatf(
                     "[%0d] round %0d: write of line %0d ID %0h ended with response %0d after %0d mesh resets, expected SLVERR",
                     mesh_cycle, round, held_writes[i].line, held_writes[i].id,
                     held_writes[i].resp_seen, resets[round]));
        end
      end

      // Write and read once more, which must pass normally
      txn = fixed_txn(0, 1'b1, dst, base + 3, 8'h3C, 8'($urandom_range(7)));
      masters[0].issue(txn);
      wait_txn(txn, 5000);
      check_okay(txn, $sformatf("round %0d: write after the mesh resets", round));
      check = fixed_txn(0, 1'b0, dst, base + 3, 8'h3D, txn.len);
      masters[0].issue(check);
      wait_txn(check, 5000);
      check_okay(check, $sformatf("round %0d: read after the mesh resets", round));
      wait_idle(5000);
      repeat (200) @(posedge clk_mesh);
      held_watch = 1'b0;
      report($sformatf("round %0d", round));
    end
    report("writes whose W beats follow mesh resets");
  endtask

  // Exclusive read then write, watching the busy bit of the reserved ID
  // Only the reservation keeps the read's ID busy once the read has finished.
  // The bit that reaches the mesh side's synchronizer must stay high while
  // the reservation becomes a loan. A zero-delay simulation shows no decode
  // glitch, so only u_busy_sync_chk tells a registered bit from a decoded one.
  task automatic exclusive_busy(int rounds);
    ni_txn txn;
    bit [5:0] id;
    bit watching;
    int low_cycles;
    for (int round = 0; round < rounds; round++) begin
      txn = fixed_txn(0, 1'b0, 1, 1 + round % 8, 8'h21, 8'd0);
      txn.lock = 1'b1;
      txn.allowed = ALLOW_EXOKAY;
      masters[0].issue(txn);
      wait_txn(txn, 20000);
      id = slaves[1].exclusive_ids[$];
      $display("[%0d] round %0d: exclusive read passed with ID %0h", mesh_cycle, round, id);
      repeat ($urandom_range(40, 5)) @(posedge clk_mesh);

      txn = fixed_txn(0, 1'b1, 1, 1 + round % 8, 8'h21, 8'd0);
      txn.lock = 1'b1;
      txn.allowed = ALLOW_EXOKAY;
      masters[0].issue(txn);
      watching = 1'b1;
      low_cycles = 0;
      while (watching) begin
        @(posedge clk_tile[1]);
        if (!g_tile[1].u_ni.u_sync_busy.d[id]) begin
          low_cycles++;
        end
        if (tgt_vifs[1].bvalid && tgt_vifs[1].bready && tgt_vifs[1].bid == id) begin
          watching = 1'b0;
        end
      end
      if (low_cycles != 0) begin
        board.fail($sformatf("round %0d: busy bit of reserved ID %0h low for %0d tile cycles",
                             round, id, low_cycles));
      end
      wait_txn(txn, 20000);
      wait_idle(20000);
    end
    if (slaves[1].exclusive_passes != rounds) begin
      board.fail($sformatf("%0d exclusive writes passed, expected %0d",
                           slaves[1].exclusive_passes, rounds));
    end
    report("exclusive busy bits");
  endtask
