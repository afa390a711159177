// NI reset cases

  localparam longint SETUP_LIMIT = 5000;

  // Stop a run whose setup is not reached
  function automatic void check_setup(longint start, string what);
    if (mesh_cycle - start > SETUP_LIMIT) begin
      $fatal(1, "[%0d] %s not reached within %0d cycles", mesh_cycle, what, SETUP_LIMIT);
    end
  endfunction

  // Cut a packet of tile 0 by a tile reset while its VC has no credit
  // Credits come back only once the tile side is up again, so the poisoned
  // tail must wait for them. The next packet of the same source follows it.
  task automatic cut_injection(bit response);
    ni_txn txn;
    longint start;
    int source;
    source = response ? 2 : 1;
    timeouts_expected = 1'b1;
    for (int round = 0; round < 4; round++) begin
      net.credit_hold[0] = 1'b1;
      if (response) begin
        masters[1].issue(fixed_txn(1, 1'b0, 0, round, 8'h21, 8'd63));
      end else begin
        masters[0].issue(fixed_txn(0, 1'b1, 1, round, 8'h12, 8'd63));
      end

      // Stall the packet partway
      start = mesh_cycle;
      while (!g_tile[0].u_ni.u_mesh.src_active[source]) begin
        @(posedge clk_mesh);
        check_setup(start, "partly injected packet");
      end
      repeat (60) @(posedge clk_mesh);
      if (!g_tile[0].u_ni.u_mesh.src_active[source]) begin
        $fatal(1, "[%0d] round %0d: the packet ended with credits withheld", mesh_cycle, round);
      end

      // Reset the tile and bring it up again with no credit returned
      tile_reset(0, $urandom_range(20, 1), 1'b0);
      start = mesh_cycle;
      while (!g_tile[0].u_ni.tile_up) begin
        @(posedge clk_mesh);
        check_setup(start, "tile side up");
      end
      $display("[%0d] round %0d: tile 0 up again, source %0d %s", mesh_cycle, round, source,
               g_tile[0].u_ni.u_mesh.src_active[source] ? "open" : "closed");

      // Queue the next packet of the same source, then return the credits
      if (response) begin
        masters[1].issue(fixed_txn(1, 1'b0, 0, round + 8, 8'h22, 8'd2));
      end else begin
        masters[0].issue(fixed_txn(0, 1'b1, 2, round, 8'h13, 8'd2));
      end
      repeat ($urandom_range(200, 20)) @(posedge clk_mesh);
      net.credit_hold[0] = 1'b0;
      wait_idle(30000);
      report($sformatf("cut round %0d", round));
    end
  endtask
