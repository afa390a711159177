// NI order tests around mesh resets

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
