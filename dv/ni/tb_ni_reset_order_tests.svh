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
