// NI reset cases

  localparam longint SETUP_LIMIT = 5000;

  // Beats of a write that fills the injection VC, the crossing and its output
  // stage, so that its tail waits in the packetizer's output register
  localparam int BACKLOG_FLITS = VC_DEPTH + 2 + 8;
  localparam int STALE_WRITE_BEATS =
      (BACKLOG_FLITS + 1 - header_flits(FLIT_W)) / flits_per_unit(FLIT_W) * beats_per_unit(FLIT_W);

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

  // Build a write to a tile outside the mesh
  function automatic ni_txn outside_write(int master, bit [7:0] id, bit [7:0] len);
    ni_txn txn;
    txn = new();
    txn.write = 1'b1;
    txn.master = master;
    txn.dst = 1;
    txn.line = -1;
    txn.outside = 1'b1;
    txn.id = id;
    txn.len = len;
    txn.addr = line_addr(MESH_X, 0, master, 0);
    txn.allowed = ALLOW_DECERR | ALLOW_SLVERR;
    for (int beat = 0; beat <= len; beat++) begin
      txn.data.push_back({$urandom, $urandom});
      txn.strb.push_back(8'hFF);
    end
    return txn;
  endfunction

  // Leave a write flit of tile 0 waiting at its crossing into a mesh reset
  // With credits withheld the write backs up to the packetizer, whose output
  // register keeps the tail. The second variant then opens a write to a tile
  // outside the mesh, whose beats the packetizer discards slowly.
  task automatic stale_write_flit(bit discard);
    longint start;
    for (int round = 0; round < 3; round++) begin
      net.credit_hold[0] = 1'b1;
      masters[0].issue(fixed_txn(0, 1'b1, 1, round, 8'h31, 8'(STALE_WRITE_BEATS - 1)));
      start = mesh_cycle;
      while (!(g_tile[0].u_ni.u_initiator.u_wr_pack.out_valid &&
               is_tail(g_tile[0].u_ni.u_initiator.u_wr_pack.out_kind) &&
               !g_tile[0].u_ni.u_initiator.u_wr_pack.out_ready)) begin
        @(posedge clk_mesh);
        check_setup(start, "write tail waiting at the crossing");
      end

      // Open a write that the packetizer discards, with its beats held back
      if (discard) begin
        masters[0].valid_pct = 3;
        masters[0].issue(outside_write(0, 8'h34, 8'd15));
        start = mesh_cycle;
        while (g_tile[0].u_ni.u_initiator.u_wr_pack.state !=
               g_tile[0].u_ni.u_initiator.u_wr_pack.PACK_DISCARD) begin
          @(posedge clk_mesh);
          check_setup(start, "refused write in discard");
        end
      end
      $display("[%0d] round %0d: write tail held in packetizer state %s", mesh_cycle, round,
               g_tile[0].u_ni.u_initiator.u_wr_pack.state.name());

      // Reset the mesh, then write and read again
      net.credit_hold[0] = 1'b0;
      mesh_reset($urandom_range(12, 3));
      masters[0].valid_pct = 90;
      masters[0].issue(fixed_txn(0, 1'b1, 2, round, 8'h32, 8'($urandom_range(7))));
      masters[0].issue(fixed_txn(0, 1'b0, 3, round, 8'h33, 8'($urandom_range(7))));
      wait_idle(20000);
      report($sformatf("stale write round %0d", round));
    end
  endtask
