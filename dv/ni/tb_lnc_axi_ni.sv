// NI unit testbench

module tb_lnc_axi_ni;
  import lnc_pkg::*;
  import lnc_ni_pkg::*;
  import tb_ni_pkg::*;

  localparam int MESH_PERIOD_PS = 1876;
  localparam longint WATCHDOG_CYCLES = 400000;
  localparam int REUSE_WINDOW = 32;
  localparam longint REUSE_BOUND = 2000;
  localparam longint SLICE_CYCLES = 65536;
  localparam int WINDOW = 8;
  localparam int LOST_TARGET = 17;

  // Tile cycles a slave keeps an answer, past the 4 slices of a stamp
  localparam int LIFETIME_HOLD = 300000;

  logic clk_mesh = 1'b0;
  logic [NT-1:0] clk_tile = '0;
  logic rst_mesh_request_n = 1'b1;
  logic [NT-1:0] rst_tile_request_n = '1;
  logic rst_mesh_n;
  logic [NT-1:0] rst_tile_n;
  logic [NT-1:0] tile_dead = '0;
  mesh_cfg_t cfg;
  ni_events_t events[NT];
  longint mesh_cycle = 0;
  string test_name;
  string report_name;
  int count;
  int late_count[NT];
  int timeout_count[NT];
  longint late_cycle[NT];
  bit timeouts_expected;
  longint watchdog_cycles = WATCHDOG_CYCLES;
  longint mesh_start = -1;
  int port_open[NT];
  int port_open_most[NT];
  longint abandoned_epochs[int][$];

  ini_vif_t ini_vifs[NT];
  tgt_vif_t tgt_vifs[NT];
  scoreboard board;
  axi_master masters[NT];
  axi_slave slaves[NT];
  net_model net;

  // Clocks
  always #(MESH_PERIOD_PS / 2) clk_mesh = ~clk_mesh;

  for (genvar t = 0; t < NT; t++) begin : g_clock
    initial begin
      #(137 * t + 50);
      forever #(1250 + 3 * t) clk_tile[t] = ~clk_tile[t];
    end
  end

  // Reset synchronizers, as the tile top has them
  lnc_reset_sync u_mesh_reset (
      .clk     (clk_mesh),
      .rst_in_n(rst_mesh_request_n),
      .rst_n   (rst_mesh_n)
  );

  // Stop a hung run, and note the first cycle after the mesh reset
  always @(posedge clk_mesh) begin
    mesh_cycle++;
    if (mesh_cycle > watchdog_cycles) begin
      $fatal(1, "watchdog expired after %0d mesh cycles", mesh_cycle);
    end
    if (!rst_mesh_n) begin
      mesh_start = -1;
    end else if (mesh_start < 0) begin
      mesh_start = mesh_cycle;
    end
    if (net != null) begin
      net.drive(!rst_mesh_n);
    end
    if (mesh_cycle % 20000 == 0 && board != null) begin
      report("progress");
    end
  end

  // Count late responses, and let targets refuse older requests after a timeout
  for (genvar t = 0; t < NT; t++) begin : g_events
    always @(posedge clk_mesh) begin
      if (rst_mesh_n && events[t].late_response) begin
        late_count[t]++;
        late_cycle[t] = mesh_cycle;
        $display("[%0d] tile %0d discarded a late response", mesh_cycle, t);
      end
      if (rst_mesh_n && events[t].timeout) begin
        timeout_count[t]++;
      end
      if (rst_mesh_n && events[t].timeout && board != null) begin
        if (!timeouts_expected) begin
          $error("[%0d] tile %0d timed out a transaction in a test without delays past NI_TIMEOUT",
                 mesh_cycle, t);
        end
        board.allow_slverr_master(t);
      end
    end
  end

  always @(negedge clk_mesh) begin
    if (net != null) begin
      net.sample(!rst_mesh_n);
    end
  end

  // Tiles
  for (genvar t = 0; t < NT; t++) begin : g_tile
    lnc_axi_if #(
        .ID_W  (8),
        .ADDR_W(ADDR_W)
    ) ini ();
    lnc_axi_if #(
        .ID_W  (6),
        .ADDR_W(ADDR_W)
    ) tgt ();
    lnc_flit_if #(.FLIT_W(FLIT_W)) inject ();
    lnc_flit_if #(.FLIT_W(FLIT_W)) eject ();
    lnc_credit_if inject_credit ();
    lnc_credit_if eject_credit ();

    lnc_reset_sync u_tile_reset (
        .clk     (clk_tile[t]),
        .rst_in_n(rst_tile_request_n[t]),
        .rst_n   (rst_tile_n[t])
    );


    lnc_axi_ni #(
        .FLIT_W   (FLIT_W),
        .MESH_X   (MESH_X),
        .MESH_Y   (MESH_Y),
        .NUM_VC   (NUM_VC),
        .NUM_RVC  (NUM_RVC),
        .VC_DEPTH (VC_DEPTH),
        .RVC_DEPTH(RVC_DEPTH),
        .ADDR_W   (ADDR_W),
        .TILE_LSB (TILE_LSB)
    ) u_ni (
        .clk_mesh     (clk_mesh),
        .rst_mesh_n   (rst_mesh_n),
        .clk_tile     (clk_tile[t]),
        .rst_tile_n   (rst_tile_n[t]),
        .tile         (coord_t'{y: 4'(t / MESH_X), x: 4'(t % MESH_X)}),
        .tile_dead    (tile_dead[t]),
        .cfg          (cfg),
        .events       (events[t]),
        .s_axi        (ini),
        .m_axi        (tgt),
        .inject       (inject),
        .inject_credit(inject_credit),
        .eject        (eject),
        .eject_credit (eject_credit)
    );

    initial begin
      ini_vifs[t] = ini;
      tgt_vifs[t] = tgt;
      wait (net != null);
      net.inject[t] = inject;
      net.inject_credit[t] = inject_credit;
      net.eject[t] = eject;
      net.eject_credit[t] = eject_credit;
    end

    // Present armed requests in the first cycle after the reset
    always @(posedge rst_tile_n[t]) begin
      if (masters[t] != null && masters[t].armed) begin
        masters[t].present_now();
      end
    end

    always @(negedge clk_tile[t]) begin
      if (masters[t] != null) begin
        masters[t].sample(!rst_tile_n[t]);
      end
      if (slaves[t] != null) begin
        slaves[t].sample(!rst_tile_n[t]);
      end
    end

    // Count the transactions open at the initiator port
    always @(posedge clk_tile[t]) begin
      if (!rst_tile_n[t]) begin
        port_open[t] = 0;
      end else begin
        port_open[t] += int'(ini.arvalid && ini.arready) + int'(ini.awvalid && ini.awready) -
            int'(ini.bvalid && ini.bready) - int'(ini.rvalid && ini.rready && ini.rlast);
        if (port_open[t] > port_open_most[t]) begin
          port_open_most[t] = port_open[t];
        end
      end
    end

    // Flag a read response raised while the mesh side is down
    logic r_was_held;
    logic r_burst_open;

    always @(posedge clk_tile[t]) begin
      if (!rst_tile_n[t]) begin
        r_was_held   <= 1'b0;
        r_burst_open <= 1'b0;
      end else begin
        if (ini.rvalid && !u_ni.mesh_up && !r_was_held && !r_burst_open && board != null) begin
          board.fail(
              $sformatf(
              "tile %0d: RVALID raised at mesh cycle %0d while the mesh side is down", t, mesh_cycle
              ));
        end
        r_was_held <= ini.rvalid && !ini.rready;
        if (ini.rvalid && ini.rready) begin
          r_burst_open <= !ini.rlast;
        end
      end
    end

    always @(posedge clk_tile[t]) begin
      if (masters[t] != null) begin
        masters[t].drive();
      end
      if (slaves[t] != null) begin
        slaves[t].drive();
      end
    end
  end

  // Build a random transaction, or none if no line is free
  function automatic ni_txn make_txn(int master, bit write, int outside_pct, int len_max);
    ni_txn txn;
    int dst;
    txn = new();
    txn.write = write;
    txn.master = master;
    txn.id = ($urandom_range(3) == 0) ? 8'($urandom) : 8'($urandom_range(3));
    dst = $urandom_range(NT - 1);
    txn.dst = dst;
    if ($urandom_range(99) < outside_pct) begin
      txn.outside = 1'b1;
      txn.line = -1;
      txn.addr = line_addr(dst % MESH_X, dst / MESH_X, master, $urandom_range(LINES - 1));
      case ($urandom_range(
          2
      ))
        0: txn.addr[TILE_LSB+:4] = 4'($urandom_range(15, MESH_X));
        1: txn.addr[TILE_LSB+4+:4] = 4'($urandom_range(15, MESH_Y));
        default: txn.addr[ADDR_W-1-$urandom_range(ADDR_W-TILE_LSB-9)] = 1'b1;
      endcase
      txn.allowed = ALLOW_DECERR;
    end else begin
      txn.line = board.claim_line(master, dst, 1'b1);
      if (txn.line < 0) begin
        return null;
      end
      txn.addr = line_addr(dst % MESH_X, dst / MESH_X, master, txn.line);
      txn.allowed = (txn.line == ERROR_LINE) ? ALLOW_SLVERR : ALLOW_OKAY;
    end
    case ($urandom_range(
        9
    ))
      0, 1, 2, 3: txn.len = 8'd0;
      4, 5, 6: txn.len = 8'($urandom_range(7));
      7, 8: txn.len = 8'($urandom_range(31));
      default: txn.len = 8'($urandom_range(len_max));
    endcase
    if (write) begin
      for (int beat = 0; beat <= txn.len; beat++) begin
        txn.data.push_back({$urandom, $urandom});
        txn.strb.push_back(($urandom_range(3) == 0) ? 8'($urandom) : 8'hFF);
      end
    end
    return txn;
  endfunction

  // Issue random traffic from one master
  task automatic master_traffic(int master, int per_master, int outside_pct, int len_max,
                                int window);
    int sent;
    ni_txn txn;
    sent = 0;
    while (sent < per_master) begin
      @(posedge clk_mesh);
      if (rst_tile_n[master] && masters[master].outstanding() < window) begin
        txn = make_txn(master, 1'($urandom_range(1)), outside_pct, len_max);
        if (txn != null) begin
          masters[master].issue(txn);
          sent++;
        end
      end
    end
  endtask

  // Issue random traffic from every master and wait for it to finish
  task automatic run_traffic(int per_master, int outside_pct, int len_max, int window);
    for (int m = 0; m < NT; m++) begin
      automatic int master = m;
      fork
        master_traffic(master, per_master, outside_pct, len_max, window);
      join_none
    end
    wait fork;
  endtask

  task automatic wait_idle(longint limit);
    longint start;
    start = mesh_cycle;
    while (board.open.size() != 0) begin
      @(posedge clk_mesh);
      if (mesh_cycle - start > limit) begin
        foreach (board.open[i]) begin
          $display("open: master %0d serial %0d write %0d id %0h addr %h len %0d",
                   board.open[i].master, board.open[i].serial, board.open[i].write,
                   board.open[i].id, board.open[i].addr, board.open[i].len);
        end
        $fatal(1, "%0d transactions still open after %0d cycles", board.open.size(), limit);
      end
    end
  endtask

  task automatic report(string phase);
    $display(
        "[%0d] %s: %0d completed, %0d error responses, %0d beats checked, %0d packets, %0d faults",
        mesh_cycle, phase, board.completed, board.error_responses, board.checked_beats,
        net.packets, net.faults);
  endtask

  // Build a transaction to a chosen line
  function automatic ni_txn fixed_txn(int master, bit write, int dst, int line, bit [7:0] id,
                                      bit [7:0] len);
    ni_txn txn;
    txn = new();
    txn.write = write;
    txn.master = master;
    txn.dst = dst;
    txn.line = line;
    txn.id = id;
    txn.len = len;
    txn.addr = line_addr(dst % MESH_X, dst / MESH_X, master, line);
    txn.allowed = ALLOW_OKAY;
    board.line_busy[board.line_key(master, dst, line)] = 1'b1;
    if (write) begin
      for (int beat = 0; beat <= len; beat++) begin
        txn.data.push_back({$urandom, $urandom});
        txn.strb.push_back(8'hFF);
      end
    end
    return txn;
  endfunction

  // Reset one tile, optionally presenting requests in its first cycle
  task automatic tile_reset(int t, int cycles, bit first_cycle);
    $display("[%0d] tile %0d reset for %0d cycles%s", mesh_cycle, t, cycles,
             first_cycle ? ", requests in the first cycle after it" : "");
    board.target_resetting[t] = 1'b1;
    board.allow_slverr(t);
    rst_tile_request_n[t] = 1'b0;
    repeat (cycles + 1) @(posedge clk_mesh);
    if (first_cycle) begin
      ni_txn txn;
      masters[t].armed = 1'b1;
      for (int w = 0; w < 2; w++) begin
        txn = make_txn(t, 1'(w), 0, 7);
        if (txn != null) begin
          masters[t].issue(txn);
        end
      end
    end
    rst_tile_request_n[t] = 1'b1;
    fork
      begin
        repeat (100) @(posedge clk_mesh);
        board.target_resetting[t] = 1'b0;
      end
    join_none
  endtask

  // Reset the mesh domain alone
  task automatic mesh_reset(int cycles);
    $display("[%0d] mesh reset for %0d cycles", mesh_cycle, cycles);
    board.mesh_resetting = 1'b1;
    board.allow_slverr(-1);
    rst_mesh_request_n = 1'b0;
    repeat (cycles) @(posedge clk_mesh);
    rst_mesh_request_n = 1'b1;
    repeat (100) @(posedge clk_mesh);
    board.mesh_resetting = 1'b0;
  endtask

  // Wait for one transaction to finish
  task automatic wait_txn(ni_txn txn, longint limit);
    longint start;
    start = mesh_cycle;
    while (!txn.done) begin
      @(posedge clk_mesh);
      if (mesh_cycle - start > limit) begin
        $fatal(1, "transaction %0d still open after %0d cycles", txn.serial, limit);
      end
    end
  endtask

  // Fault the next packet that matches
  function automatic void add_rule(int src, int dst, int mclass, int write, fault_e fault,
                                   int delay);
    fault_rule rule;
    rule = new(src, dst, mclass, write, fault, delay);
    net.rules.push_back(rule);
  endfunction

  // Short timeout and drain bound for fault tests
  task automatic set_fault_config();
    timeouts_expected = 1'b1;
    // Keep every fault delay below the drain bound (1,311 cycles here) and
    // above the timeout, as the network guarantees the first
    cfg.probe_ttl = 8'd16;
    cfg.backoff_limit = 8'd64;
    cfg.ni_timeout = 16'd900;
    net.timeout = 900;
    net.delay_cycles = 1150;
  endtask

  // Make transfers fast and the drain bound long (1,311 cycles here)
  task automatic set_quick_config();
    cfg.probe_ttl = 8'd16;
    cfg.backoff_limit = 8'd64;
    net.latency_min = 2;
    net.latency_max = 10;
    for (int t = 0; t < NT; t++) begin
      masters[t].valid_pct = 100;
      masters[t].ready_pct = 100;
      slaves[t].ready_pct  = 100;
      slaves[t].delay_max  = 2;
    end
  endtask

  // Short drain bound (108 cycles here) and a chosen timeout for order tests
  task automatic set_order_config(int timeout);
    set_quick_config();
    cfg.probe_ttl = 8'd1;
    cfg.backoff_limit = 8'd1;
    cfg.ni_timeout = 16'(timeout);
    net.timeout = timeout;
  endtask

  // Check the late responses counted at one tile
  function automatic void check_late(int t, int expected, string phase);
    $display("[%0d] %s: tile %0d counted %0d late responses", mesh_cycle, phase, t, late_count[t]);
    if (late_count[t] != expected) begin
      board.fail(
          $sformatf(
          "%s: tile %0d counted %0d late responses, expected %0d", phase, t, late_count[t], expected
          ));
    end
  endfunction

  // Check that a transaction completed without an error
  function automatic void check_okay(ni_txn txn, string phase);
    if (txn.resp_seen != RESP_OKAY) begin
      board.fail($sformatf(
                 "%s: transaction %0d ended with response %0d", phase, txn.serial, txn.resp_seen));
    end
  endfunction

  // Check that a transaction reused the tag of an abandoned one
  function automatic void check_reuse(ni_txn old_txn, ni_txn new_txn);
    $display("[%0d] old use: tag %0d generation %0d, new use: tag %0d generation %0d", mesh_cycle,
             old_txn.tag, old_txn.generation, new_txn.tag, new_txn.generation);
    if (new_txn.tag != old_txn.tag || new_txn.generation == old_txn.generation) begin
      board.fail($sformatf(
                 "new use took tag %0d generation %0d after tag %0d generation %0d",
                 new_txn.tag,
                 new_txn.generation,
                 old_txn.tag,
                 old_txn.generation
                 ));
    end
  endfunction

  // Count the requests of one master that reached a slave for one line
  function automatic int line_requests(int t, int master, int line, bit write);
    int found;
    found = 0;
    if (write) begin
      foreach (slaves[t].aw_log[i]) begin
        if (int'(slaves[t].aw_log[i][MASTER_LSB+:8]) == master &&
            int'(slaves[t].aw_log[i][LINE_LSB+:8]) == line) begin
          found++;
        end
      end
    end else begin
      foreach (slaves[t].ar_log[i]) begin
        if (int'(slaves[t].ar_log[i][MASTER_LSB+:8]) == master &&
            int'(slaves[t].ar_log[i][LINE_LSB+:8]) == line) begin
          found++;
        end
      end
    end
    return found;
  endfunction

  // Wait until a mesh cycle
  // Hold one request past NI_TIMEOUT, reuse its tag, then let the late answer come
  task automatic stale_phase(bit write, int line, bit [7:0] old_id, bit [7:0] new_id, int late,
                             string kind);
    ni_txn old_txn;
    ni_txn new_txn;
    longint begin_cycle;
    $display("[%0d] %s held at the slave of tile 1", mesh_cycle, kind);
    slaves[1].hold_line[line] = 4000;
    begin_cycle = mesh_cycle;
    old_txn = fixed_txn(0, write, 1, line, old_id, 8'd3);
    old_txn.allowed = ALLOW_SLVERR;
    masters[0].issue(old_txn);
    wait_txn(old_txn, 5000);
    $display("[%0d] held %s timed out", mesh_cycle, kind);

    // Reuse its tag before the slave answers
    wait_until(begin_cycle + 4600);
    new_txn = fixed_txn(0, write, 1, line + 1, new_id, 8'd3);
    masters[0].issue(new_txn);
    wait_txn(new_txn, 5000);
    check_okay(new_txn, "new use");
    check_reuse(old_txn, new_txn);
    check_late(0, late, kind);
  endtask

  task automatic wait_until(longint cycle);
    while (mesh_cycle < cycle) begin
      @(posedge clk_mesh);
    end
  endtask

  // Pass twice as many transactions as there are tags and time them
  // Tags held after a good response run out after the first NUM_TAGS, and the
  // rest then wait at least two drain bounds (2,622 cycles), above REUSE_BOUND.
  task automatic timed_reuse(bit write);
    ni_txn txn;
    longint begin_cycle;
    longint elapsed;
    int dst;
    int line;
    begin_cycle = mesh_cycle;
    for (int i = 0; i < 2 * NUM_TAGS; i++) begin
      while (masters[0].outstanding() >= REUSE_WINDOW) begin
        @(posedge clk_mesh);
      end
      if (write) begin
        txn = fixed_txn(0, 1'b1, 1, 16 + i, 8'(i), 8'd0);
      end else begin
        // Spread exclusive reads over four IDs and every tile
        dst = (i / 4) % NT;
        line = 16 + (i % 4) + 4 * (i / 16);
        txn = fixed_txn(0, 1'b0, dst, line, 8'(i % 4), 8'd3);
        txn.lock = 1'b1;
        txn.allowed = ALLOW_EXOKAY;
        for (int beat = 0; beat <= 3; beat++) begin
          txn.beat_resp.push_back(RESP_EXOKAY);
        end
      end
      masters[0].issue(txn);
    end
    wait_idle(20000);
    elapsed = mesh_cycle - begin_cycle;
    $display("[%0d] %0d %s finished in %0d cycles, bound %0d", mesh_cycle, 2 * NUM_TAGS,
             write ? "writes" : "exclusive reads", elapsed, REUSE_BOUND);
    if (elapsed > REUSE_BOUND) begin
      board.fail($sformatf(
                 "%0d %s took %0d cycles, bound %0d",
                 2 * NUM_TAGS,
                 write ? "writes" : "exclusive reads",
                 elapsed,
                 REUSE_BOUND
                 ));
    end
  endtask

  // Epoch slice of a mesh cycle, counted from the first cycle after the mesh reset
  function automatic longint slice_of(longint cycle);
    return (cycle - mesh_start) / SLICE_CYCLES;
  endfunction

  function automatic longint slice_left();
    return SLICE_CYCLES - (mesh_cycle - mesh_start) % SLICE_CYCLES;
  endfunction

  // Wait for a cycle a given distance into the next slice
  task automatic wait_next_slice(longint into);
    wait_until(mesh_cycle + slice_left() + into);
  endtask

  // Keep a step clear of the end of its slice
  task automatic keep_clear(longint cycles);
    if (slice_left() < cycles) begin
      wait_next_slice(200);
    end
  endtask

  // Expected epoch of a new use of a tag, as an absolute slice number
  // The window of slice s holds epochs s to s + WINDOW - 1. An abandoned
  // epoch is out of use until its slice has passed. Returns -1 for a full
  // window.
  function automatic longint expected_epoch(int tag, longint slice);
    bit taken;
    if (!abandoned_epochs.exists(tag)) begin
      return slice;
    end
    for (int i = abandoned_epochs[tag].size() - 1; i >= 0; i--) begin
      if (abandoned_epochs[tag][i] < slice) begin
        abandoned_epochs[tag].delete(i);
      end
    end
    for (longint epoch = slice; epoch < slice + WINDOW; epoch++) begin
      taken = 1'b0;
      foreach (abandoned_epochs[tag][i]) begin
        if (abandoned_epochs[tag][i] == epoch) begin
          taken = 1'b1;
        end
      end
      if (!taken) begin
        return epoch;
      end
    end
    return -1;
  endfunction

  // Check the tag and epoch a request took
  function automatic void check_use(ni_txn txn, int tag, longint epoch, string phase);
    $display("[%0d] %s: transaction %0d took tag %0d epoch %0d, expected tag %0d epoch %0d",
             mesh_cycle, phase, txn.serial, txn.tag, txn.generation, tag, epoch % 16);
    if (txn.tag != tag || txn.generation != int'(epoch % 16)) begin
      board.fail($sformatf("%s: transaction %0d took tag %0d epoch %0d, expected tag %0d epoch %0d",
                           phase, txn.serial, txn.tag, txn.generation, tag, epoch % 16));
    end
  endfunction

  function automatic void check_count(string what, int seen, int expected);
    $display("[%0d] %s: %0d, expected %0d", mesh_cycle, what, seen, expected);
    if (seen != expected) begin
      board.fail($sformatf("%s: %0d, expected %0d", what, seen, expected));
    end
  endfunction

  // Issue one request to tile 1 and wait for it, faulting its answer
  // After a timeout the tag stays out of use until the scan abandons the use,
  // so the next request waits for that to keep to the same tag.
  task automatic one_request(ni_txn txn, fault_e fault, longint delay);
    if (fault != FAULT_NONE) begin
      add_rule(1, 0, 1, int'(txn.write), fault, int'(delay));
      txn.allowed = ALLOW_SLVERR;
    end
    masters[0].issue(txn);
    wait_txn(txn, 5000);
    if (fault != FAULT_NONE) begin
      repeat (100) @(posedge clk_mesh);
    end
  endtask

  // Lose the answers of reads on tag 0 until more than 16 are lost
  // The window takes 8 losses at once and then one per slice. While it is
  // full, a read goes to tag 1 and completes.
  task automatic lost_answers();
    ni_txn txn;
    longint slice;
    longint epoch;
    int lost;
    int line;
    lost = 0;
    line = 16;
    while (lost < LOST_TARGET) begin
      keep_clear(1500);
      slice = slice_of(mesh_cycle);
      epoch = expected_epoch(0, slice);
      txn = fixed_txn(0, 1'b0, 1, line++, 8'h10, 8'd1);
      if (epoch < 0) begin
        one_request(txn, FAULT_NONE, 0);
        check_okay(txn, "read while tag 0 is out of use");
        check_use(txn, 1, expected_epoch(1, slice), "read while tag 0 is out of use");
        wait_next_slice(200);
      end else begin
        one_request(txn, FAULT_DROP, 0);
        check_use(txn, 0, epoch, $sformatf("lost read %0d", lost + 1));
        abandoned_epochs[0].push_back(epoch);
        lost++;
      end
    end
    report("answers lost on tag 0");

    // Complete new reads on tag 0 in the next slice, and writes on tag 63
    wait_next_slice(200);
    slice = slice_of(mesh_cycle);
    for (int i = 0; i < 4; i++) begin
      txn = fixed_txn(0, 1'b0, 1, line++, 8'h10, 8'd3);
      one_request(txn, FAULT_NONE, 0);
      check_okay(txn, "read after the losses");
      check_use(txn, 0, expected_epoch(0, slice), "read after the losses");
      txn = fixed_txn(0, 1'b1, 1, line++, 8'h20, 8'd3);
      one_request(txn, FAULT_NONE, 0);
      check_okay(txn, "write after the losses");
      check_use(txn, 63, expected_epoch(63, slice), "write after the losses");
    end
    check_count("timeouts at tile 0", timeout_count[0], lost);
    check_count("late responses at tile 0", late_count[0], 0);
    check_count("error responses", board.error_responses, lost);
    wait_idle(5000);
    report("tag 0 after the losses");
  endtask

  // Fill a tag's window, with the first use's answer arriving near the slice end
  // The late answer of the slice's own epoch arrives a few hundred cycles
  // before or after the slice ends. Before, it frees its epoch at once, so the
  // tag is used again within the slice with that epoch. After, the epoch has
  // left the window, the tag is used again from the slice boundary on, and
  // the answer arrives while that use is open and completes nothing.
  task automatic late_near_bound(bit write, bit early, ref int line);
    ni_txn txn;
    ni_txn first;
    longint slice;
    longint boundary;
    longint arrival;
    int tag;
    int other;
    int late_start;
    string kind;
    kind = $sformatf("%s answer %s the slice end", write ? "write" : "read",
                     early ? "before" : "after");
    tag = write ? 63 : 0;
    other = write ? 62 : 1;
    wait_next_slice(200);
    slice = slice_of(mesh_cycle);
    boundary = mesh_cycle + slice_left();
    arrival = early ? boundary - 300 : boundary + 300;
    late_start = late_count[0];
    $display("[%0d] %s: slice %0d ends at cycle %0d, late answer due at %0d", mesh_cycle, kind,
             slice, boundary, arrival);

    // The first use times out and its answer comes late
    first = fixed_txn(0, write, 1, line++, 8'h30, 8'd1);
    one_request(first, FAULT_DELAY, arrival - mesh_cycle - 40);
    check_use(first, tag, slice, kind);
    abandoned_epochs[tag].push_back(slice);

    // Seven more uses lose their answers and fill the window
    for (int i = 1; i < WINDOW; i++) begin
      txn = fixed_txn(0, write, 1, line++, 8'(8'h30 + i), 8'd1);
      one_request(txn, FAULT_DROP, 0);
      check_use(txn, tag, slice + i, kind);
      abandoned_epochs[tag].push_back(slice + i);
    end
    txn = fixed_txn(0, write, 1, line++, 8'h3F, 8'd1);
    one_request(txn, FAULT_NONE, 0);
    check_okay(txn, kind);
    check_use(txn, other, expected_epoch(other, slice), {kind, ", window full"});

    // Before the slice end, the late answer frees its epoch
    if (early) begin
      wait_until(boundary - 150);
      check_late_arrival(kind, late_start, boundary, 1'b1);
      abandoned_epochs[tag].delete(0);
      slice = slice_of(mesh_cycle);
      txn = fixed_txn(0, write, 1, line++, 8'h3E, 8'd1);
      one_request(txn, FAULT_NONE, 0);
      check_okay(txn, {kind, ", tag used again"});
      check_use(txn, tag, expected_epoch(tag, slice), {kind, ", tag used again"});
      if (slice_of(mesh_cycle) != slice_of(boundary - 1)) begin
        board.fail($sformatf("%s: tag used again only at cycle %0d, after the slice end", kind,
                             mesh_cycle));
      end
    end else begin
      // After it, the tag is used from the boundary on, and the late answer
      // arrives while the new use is open at the slave
      wait_until(boundary + 50);
      slice = slice_of(mesh_cycle);
      txn = fixed_txn(0, write, 1, line++, 8'h3E, 8'd1);
      slaves[1].hold_line[txn.line] = 400;
      one_request(txn, FAULT_NONE, 0);
      check_okay(txn, {kind, ", tag used again"});
      check_use(txn, tag, expected_epoch(tag, slice), {kind, ", tag used again"});
      check_late_arrival(kind, late_start, boundary, 1'b0);
      if (late_cycle[0] >= mesh_cycle) begin
        board.fail($sformatf("%s: late answer at cycle %0d, after the new use ended", kind,
                             late_cycle[0]));
      end
    end
  endtask

  // Check that one late answer arrived on the intended side of a slice end
  function automatic void check_late_arrival(string kind, int late_start, longint boundary,
                                             bit early);
    check_count({kind, ": late responses"}, late_count[0] - late_start, 1);
    if (early ? (late_cycle[0] >= boundary) : (late_cycle[0] <= boundary)) begin
      board.fail($sformatf("%s: late answer at cycle %0d, slice end at %0d", kind, late_cycle[0],
                           boundary));
    end
  endfunction

  // Late answers just before and just after the end of their epoch's slice
  // Reads fill tag 0 and writes tag 63, so each phase starts from a free window.
  task automatic late_window();
    int line;
    line = 16;
    late_near_bound(1'b0, 1'b1, line);
    late_near_bound(1'b1, 1'b0, line);
    check_count("timeouts at tile 0", timeout_count[0], 2 * WINDOW);
    check_count("late responses at tile 0", late_count[0], 2);
    check_count("error responses", board.error_responses, 2 * WINDOW);
    wait_idle(5000);
    report("late answers near the slice end");
  endtask

  // Hold a read's answer for 16 slices, until its epoch opens its tag's window again
  // A new read then takes the same tag and epoch. The old answer arrives while
  // the new read is open, and its stamp, 16 slices old, must keep it from
  // completing that read. The new read's request is held too, so its own
  // answer comes after the old one.
  task automatic expired_answer();
    ni_txn old_txn;
    ni_txn new_txn;
    longint slice;
    longint arrival;
    longint issued;
    keep_clear(3000);
    slice = slice_of(mesh_cycle);
    arrival = mesh_start + (slice + 16) * SLICE_CYCLES + 1200;
    old_txn = fixed_txn(0, 1'b0, 1, 16, 8'h10, 8'd1);
    add_rule(1, 0, 1, 0, FAULT_DELAY, int'(arrival - mesh_cycle - 40));
    old_txn.allowed = ALLOW_SLVERR;
    masters[0].issue(old_txn);
    wait_txn(old_txn, 5000);
    check_use(old_txn, 0, slice, "held read");
    $display("[%0d] answer of transaction %0d held until about cycle %0d", mesh_cycle,
             old_txn.serial, arrival);

    // Wait for the epoch to come round, then read another line on the same tag
    wait_until(mesh_start + (slice + 16) * SLICE_CYCLES + 200);
    new_txn = fixed_txn(0, 1'b0, 1, 17, 8'h10, 8'd1);
    add_rule(0, 1, 0, 0, FAULT_DELAY, 1500);
    issued = mesh_cycle;
    masters[0].issue(new_txn);
    wait_txn(new_txn, 5000);
    check_use(new_txn, 0, slice + 16, "read on the epoch of the held answer");
    check_okay(new_txn, "read on the epoch of the held answer");
    if (late_cycle[0] < issued) begin
      board.fail($sformatf("held answer arrived at cycle %0d, before the new read at %0d",
                           late_cycle[0], issued));
    end
    check_late(0, 1, "held answer");
    wait_idle(5000);
    report("answer held for 16 slices");
  endtask

  // Keep a read and a write at the slave until their stamps have expired
  // Both time out at the initiator. The target marks their slots expired, and
  // when the slave answers, it frees the slots and sends nothing, so the
  // initiator counts no late answer. Later requests to the tile wait for the
  // slave to finish the held ones and then complete.
  task automatic slave_past_lifetime();
    ni_txn held[2];
    ni_txn later;
    longint start;
    start = mesh_cycle;
    for (int w = 0; w < 2; w++) begin
      slaves[1].hold_line[16+w] = LIFETIME_HOLD;
      held[w] = fixed_txn(0, 1'(w), 1, 16 + w, 8'(w), 8'd3);
      held[w].allowed = ALLOW_SLVERR;
      masters[0].issue(held[w]);
    end
    foreach (held[w]) wait_txn(held[w], 5000);
    $display("[%0d] held read and write timed out, slave answers after %0d tile cycles", mesh_cycle,
             LIFETIME_HOLD);

    // Wait past the slave's answers, then use the tile again
    wait_until(start + 5 * SLICE_CYCLES + 100000);
    check_late(0, 0, "answers after the lifetime");
    for (int w = 0; w < 2; w++) begin
      later = fixed_txn(0, 1'(w), 1, 20 + w, 8'(4 + w), 8'd3);
      masters[0].issue(later);
      wait_txn(later, 5000);
      check_okay(later, "request after the held ones");
    end
    check_late(0, 0, "requests after the held ones");
    wait_idle(5000);
    report("slave answers after the lifetime");
  endtask

  // Keep more requests ready than there are tags, with slow slaves
  task automatic open_limit();
    ni_txn txn;
    for (int t = 0; t < NT; t++) begin
      slaves[t].delay_max = 600;
    end
    for (int i = 0; i < 3 * NUM_TAGS; i++) begin
      txn = fixed_txn(0, 1'(i % 3 == 0), 1 + i % (NT - 1), 16 + i / (NT - 1), 8'(i), 8'd1);
      masters[0].issue(txn);
    end
    wait_idle(50000);
    check_count("most transactions open at the initiator port of tile 0", port_open_most[0],
                NUM_TAGS);
    report("requests above the tag count");
  endtask

`include "tb_ni_reset_cases.svh"
`include "tb_ni_reset_order_tests.svh"

  // Reset both domains and start the models
  task automatic start();
    rst_mesh_request_n = 1'b0;
    rst_tile_request_n = '0;
    cfg = MESH_CFG_RESET;
    cfg.probe_ttl = 8'd4;
    cfg.backoff_limit = 8'd4;
    cfg.ni_timeout = 16'd4096;
    board = new();
    net = new(board);
    net.timeout = cfg.ni_timeout;
    #1;
    for (int t = 0; t < NT; t++) begin
      masters[t] = new(ini_vifs[t], board, t);
      slaves[t]  = new(tgt_vifs[t], t);
    end
    repeat (5) @(posedge clk_mesh);
    rst_mesh_request_n = 1'b1;
    rst_tile_request_n = '1;
    repeat (40) @(posedge clk_mesh);
  endtask

  task automatic finish();
    repeat (100) @(posedge clk_mesh);
    foreach (masters[t]) begin
      if (masters[t].outstanding() != 0) begin
        board.fail($sformatf("master %0d still has %0d transactions", t, masters[t].outstanding()));
      end
    end
    report("end");
    if (board.errors != 0) begin
      $fatal(1, "%0d errors", board.errors);
    end
    $display("PASS %s", report_name);
    $finish;
  endtask

  // Tests
  initial begin
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "loopback";
    end
    if (!$value$plusargs("name=%s", report_name)) begin
      report_name = {"ni_", test_name};
    end
    if (!$value$plusargs("count=%d", count)) begin
      count = 300;
    end
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    $display("test %s, FLIT_W %0d", test_name, FLIT_W);
    start();
    case (test_name)
      "loopback": begin
        run_traffic(count, 0, 63, 12);
        wait_idle(100000);
        report("traffic");
      end
      "decerr": begin
        run_traffic(200, 25, 31, 12);
        wait_idle(100000);
        report("traffic");
      end
      "timeout": begin
        set_fault_config();
        net.drop_pct  = 20;
        net.delay_pct = 20;
        run_traffic(count / 2, 0, 31, 12);
        wait_idle(100000);
        report("traffic");
      end
      "poison": begin
        set_fault_config();
        net.poison_pct   = 25;
        net.truncate_pct = 25;
        run_traffic(count / 2, 0, 31, 12);
        wait_idle(100000);
        report("traffic");
      end
      "faults": begin
        set_fault_config();
        net.drop_pct = 10;
        net.poison_pct = 10;
        net.truncate_pct = 10;
        net.delay_pct = 10;
        net.notice_pct = 10;
        run_traffic(count / 2, 10, 31, 12);
        wait_idle(100000);
        report("traffic");
      end
      "tile_reset": begin
        fork
          run_traffic(count / 2, 5, 31, 12);
          begin
            for (int i = 0; i < 6; i++) begin
              repeat ($urandom_range(1500, 300)) @(posedge clk_mesh);
              tile_reset($urandom_range(NT - 1), $urandom_range(30, 2), 1'($urandom_range(1)));
            end
          end
        join
        wait_idle(100000);
        report("traffic");
      end
      "double_tile_reset": begin
        fork
          run_traffic(count / 2, 5, 31, 12);
          begin
            for (int i = 0; i < 4; i++) begin
              int t;
              t = $urandom_range(NT - 1);
              repeat ($urandom_range(1500, 300)) @(posedge clk_mesh);
              tile_reset(t, $urandom_range(8, 2), 1'b1);
              repeat ($urandom_range(6, 1)) @(posedge clk_mesh);
              tile_reset(t, $urandom_range(8, 2), 1'b1);
            end
          end
        join
        wait_idle(100000);
        report("traffic");
      end
      "mesh_reset": begin
        fork
          run_traffic(count / 2, 5, 31, 12);
          begin
            for (int i = 0; i < 4; i++) begin
              repeat ($urandom_range(1500, 300)) @(posedge clk_mesh);
              mesh_reset($urandom_range(20, 1));
            end
          end
        join
        wait_idle(100000);
        report("traffic");
      end
      "reset_first_cycle": begin
        for (int t = 0; t < NT; t++) begin
          tile_reset(t, 4 + t, 1'b1);
          wait_idle(20000);
        end
        report("tile resets");
        board.mesh_resetting = 1'b0;
        rst_mesh_request_n   = 1'b0;
        repeat (3) @(posedge clk_mesh);
        for (int t = 0; t < NT; t++) begin
          masters[t].issue(make_txn(t, 1'b1, 0, 7));
          masters[t].issue(make_txn(t, 1'b0, 0, 7));
        end
        repeat (10) @(posedge clk_mesh);
        rst_mesh_request_n = 1'b1;
        wait_idle(20000);
        report("mesh reset");
      end
      "same_id_read": begin
        ni_txn reads[$];
        int order[$];
        net.latency_max = 300;
        for (int i = 0; i < 8; i++) begin
          reads.push_back(fixed_txn(0, 1'b0, 1, i, 8'h07, 8'($urandom_range(3))));
          masters[0].issue(reads[i]);
        end
        for (int i = 0; i < 8; i++) begin
          masters[2].issue(fixed_txn(2, 1'b0, (i % 2 == 0) ? 1 : 3, 8 + i / 2, 8'h07, 8'd1));
        end
        wait_idle(50000);
        foreach (slaves[1].ar_log[i]) begin
          if (int'(slaves[1].ar_log[i][MASTER_LSB+:8]) == 0) begin
            order.push_back(int'(slaves[1].ar_log[i][LINE_LSB+:8]));
          end
        end
        foreach (order[i]) begin
          if (order[i] != i) begin
            board.fail($sformatf("reads with one ARID reached tile 1 out of order: %p", order));
            break;
          end
        end
        report("same ID reads");
      end
      "fused_tile": begin
        ni_txn txn;
        int sent;
        tile_dead[1] = 1'b1;
        rst_mesh_request_n = 1'b0;
        repeat (5) @(posedge clk_mesh);
        rst_mesh_request_n = 1'b1;
        repeat (40) @(posedge clk_mesh);
        sent = 0;
        while (sent < count / 4) begin
          @(posedge clk_mesh);
          if (masters[1].outstanding() < 12) begin
            txn = make_txn(1, 1'($urandom_range(1)), 10, 31);
            if (txn != null) begin
              txn.allowed = ALLOW_DECERR;
              masters[1].issue(txn);
              sent++;
            end
          end
        end
        wait_idle(50000);
        if (net.packets != 0) begin
          board.fail($sformatf("a fused-off tile sent %0d packets", net.packets));
        end
        report("fused-off tile");
      end
      "stalled_target": begin
        ni_txn writes[$];
        ni_txn txn;
        for (int round = 0; round < 4; round++) begin
          // Hold AWREADY low so that write tails wait for the command queue
          $display("[%0d] round %0d: stalling the target of tile 1", mesh_cycle, round);
          slaves[1].ready_pct = 0;
          writes.delete();
          for (int i = 0; i < 8; i++) begin
            txn = fixed_txn(0, 1'b1, 1, i, 8'(i), 8'((i % 3 == 0) ? 0 : 3 * i + round));
            writes.push_back(txn);
            masters[0].issue(txn);
          end
          repeat (1000 + round) @(posedge clk_mesh);
          slaves[1].ready_pct = 85;
          foreach (writes[i]) begin
            wait_txn(writes[i], 20000);
          end

          // Read every line back
          foreach (writes[i]) begin
            masters[0].issue(fixed_txn(0, 1'b0, 1, i, 8'(i), writes[i].len));
          end
          wait_idle(20000);
        end
        report("stalled target");
      end
      "recovery_eject": begin
        ni_txn txn;
        int normal_free;
        int recovery_free;
        // Fill the normal request VCs of tile 1 behind a stalled target
        $display("[%0d] stalling the target of tile 1, requests on normal VCs", mesh_cycle);
        slaves[1].ready_pct = 0;
        net.vc_choice = VC_NORMAL;
        for (int i = 0; i < 12; i++) begin
          masters[0].issue(fixed_txn(0, 1'b1, 1, i, 8'(i), 8'd63));
        end
        repeat (1500) @(posedge clk_mesh);
        normal_free = net.credits_held(1, 1'b0, 1'b0);
        $display("[%0d] normal request VCs of tile 1 hold %0d free slots", mesh_cycle, normal_free);
        if (normal_free != 0) begin
          board.fail($sformatf("normal request VCs of tile 1 not full, %0d slots free", normal_free
                     ));
        end

        // Eject requests on recovery VCs while the normal VCs stay full
        $display("[%0d] requests on recovery VCs", mesh_cycle);
        net.vc_choice = VC_RECOVERY;
        for (int i = 0; i < 3; i++) begin
          masters[2].issue(fixed_txn(2, 1'b0, 1, i, 8'(i), 8'd0));
        end
        repeat (400) @(posedge clk_mesh);
        recovery_free = net.credits_held(1, 1'b0, 1'b1);
        $display("[%0d] recovery request VCs of tile 1 hold %0d free slots", mesh_cycle,
                 recovery_free);
        if (recovery_free == NUM_RVC * RVC_DEPTH) begin
          board.fail("no request was ejected on a recovery VC");
        end
        slaves[1].ready_pct = 85;
        wait_idle(20000);

        // Carry requests and responses of both classes on recovery VCs only
        $display("[%0d] random traffic on recovery VCs", mesh_cycle);
        run_traffic(count, 10, 15, 6);
        wait_idle(40000);
        repeat (200) @(posedge clk_mesh);
        net.check_credits_home();
        report("recovery VCs");
      end
      "exclusive": begin
        ni_txn txn;
        ni_txn others[$];
        addr_t target_addr;
        int logged;

        // Pass an exclusive pair while other reads take the free IDs
        $display("[%0d] exclusive read and write, other reads in between", mesh_cycle);
        txn = fixed_txn(0, 1'b0, 1, 1, 8'h21, 8'd0);
        txn.lock = 1'b1;
        txn.allowed = ALLOW_EXOKAY;
        masters[0].issue(txn);
        wait_txn(txn, 20000);
        slaves[1].delay_max = 400;
        for (int i = 0; i < 4; i++) begin
          others.push_back(fixed_txn(2, 1'b0, 1, i, 8'(i), 8'd7));
          masters[2].issue(others[i]);
        end
        repeat (60) @(posedge clk_mesh);
        txn = fixed_txn(0, 1'b1, 1, 1, 8'h21, 8'd0);
        txn.lock = 1'b1;
        txn.allowed = ALLOW_EXOKAY;
        masters[0].issue(txn);
        wait_txn(txn, 20000);
        wait_idle(20000);
        slaves[1].delay_max = 12;
        logged = slaves[1].exclusive_ids.size();
        if (logged != 2 || slaves[1].exclusive_ids[0] != slaves[1].exclusive_ids[1]) begin
          board.fail($sformatf(
                     "exclusive pair reached the slave with IDs %p", slaves[1].exclusive_ids));
        end
        if (slaves[1].exclusive_passes != 1) begin
          board.fail($sformatf("%0d exclusive writes passed, expected 1", slaves[1].exclusive_passes
                     ));
        end
        masters[0].issue(fixed_txn(0, 1'b0, 1, 1, 8'h05, 8'd0));
        wait_idle(20000);
        report("exclusive pass");

        // Fail an exclusive pair after another master writes the address
        $display("[%0d] exclusive read, a plain write of another master, exclusive write",
                 mesh_cycle);
        txn = fixed_txn(0, 1'b0, 1, 2, 8'h22, 8'd0);
        txn.lock = 1'b1;
        txn.allowed = ALLOW_EXOKAY;
        masters[0].issue(txn);
        wait_txn(txn, 20000);
        target_addr = txn.addr;
        txn = fixed_txn(3, 1'b1, 1, 2, 8'h09, 8'd0);
        txn.addr = target_addr;
        masters[3].issue(txn);
        wait_txn(txn, 20000);
        txn = fixed_txn(0, 1'b1, 1, 2, 8'h22, 8'd0);
        txn.lock = 1'b1;
        txn.allowed = ALLOW_OKAY;
        masters[0].issue(txn);
        wait_txn(txn, 20000);
        if (slaves[1].exclusive_fails != 1) begin
          board.fail(
              $sformatf(
              "%0d exclusive writes failed at the slave, expected 1", slaves[1].exclusive_fails));
        end
        masters[0].issue(fixed_txn(0, 1'b0, 1, 2, 8'h05, 8'd0));
        wait_idle(20000);
        report("exclusive fail");

        // Fail an exclusive write that no exclusive read of its thread went before
        $display("[%0d] exclusive write without a read", mesh_cycle);
        logged = slaves[1].exclusive_ids.size();
        txn = fixed_txn(0, 1'b1, 1, 3, 8'h23, 8'd0);
        txn.lock = 1'b1;
        txn.allowed = ALLOW_OKAY;
        masters[0].issue(txn);
        wait_txn(txn, 20000);
        if (slaves[1].exclusive_ids.size() != logged) begin
          board.fail("an exclusive write without a reserved ID reached the slave");
        end
        masters[0].issue(fixed_txn(0, 1'b0, 1, 3, 8'h05, 8'd0));
        wait_idle(20000);
        report("exclusive write alone");
      end
      "write_tag_reuse": begin
        set_quick_config();
        timed_reuse(1'b1);
        report("write tag reuse");
      end
      "read_beat_resp": begin
        ni_txn txn;
        set_quick_config();

        // Fail the middle beat of a read burst at the slave
        $display("[%0d] read burst with a failing middle beat", mesh_cycle);
        slaves[1].error_beat_line = 200;
        for (int error_beat = 1; error_beat < 7; error_beat += 2) begin
          slaves[1].error_beat = error_beat;
          txn = fixed_txn(0, 1'b0, 1, 200, 8'h31, 8'd7);
          txn.allowed = ALLOW_OKAY | ALLOW_SLVERR;
          for (int beat = 0; beat <= 7; beat++) begin
            txn.beat_resp.push_back((beat == error_beat) ? RESP_SLVERR : RESP_OKAY);
          end
          masters[0].issue(txn);
          wait_txn(txn, 20000);
        end
        slaves[1].error_beat_line = -1;
        report("failing middle beat");

        // Pass EXOKAY bursts and reuse their tags at once
        $display("[%0d] exclusive read bursts", mesh_cycle);
        timed_reuse(1'b0);
        report("exclusive reads");
      end
      "reset_read": begin
        ni_txn txn;
        longint begin_cycle;
        int latency;
        set_quick_config();
        net.latency_min = 8;
        net.latency_max = 8;
        slaves[1].delay_max = 0;

        // Time one read from tile 0 to tile 1
        txn = fixed_txn(0, 1'b0, 1, 16, 8'h11, 8'd3);
        begin_cycle = mesh_cycle;
        masters[0].issue(txn);
        wait_txn(txn, 20000);
        latency = int'(mesh_cycle - begin_cycle);
        $display("[%0d] read latency %0d cycles", mesh_cycle, latency);

        // Reset the tile, then the mesh around the return of the first read
        for (int lead = 0; lead < 24; lead++) begin
          tile_reset(0, 2, 1'b0);
          repeat (60) @(posedge clk_mesh);
          txn = fixed_txn(0, 1'b0, 1, 16 + lead, 8'h12, 8'd3);
          masters[0].issue(txn);
          repeat (latency + 4 - lead) @(posedge clk_mesh);
          mesh_reset(20);
          wait_txn(txn, 20000);
        end
        report("reads around a mesh reset");

        // Read normally after a tile reset
        tile_reset(0, 2, 1'b0);
        repeat (160) @(posedge clk_mesh);
        txn = fixed_txn(0, 1'b0, 1, 48, 8'h13, 8'd3);
        masters[0].issue(txn);
        wait_txn(txn, 20000);
        report("read after a tile reset");
      end
      "old_write": begin
        ni_txn txn;
        set_fault_config();
        // Tile reset while an old write is in the network
        add_rule(0, 1, 0, 1, FAULT_DELAY, 400);
        txn = fixed_txn(0, 1'b1, 1, 3, 8'h01, 8'd3);
        masters[0].issue(txn);
        repeat (60) @(posedge clk_mesh);
        board.line_busy.delete(board.line_key(0, 1, 3));
        rst_tile_request_n[0] = 1'b0;
        repeat (5) @(posedge clk_mesh);
        masters[0].armed = 1'b1;
        txn = fixed_txn(0, 1'b1, 1, 3, 8'h02, 8'd3);
        masters[0].issue(txn);
        rst_tile_request_n[0] = 1'b1;
        wait_txn(txn, 20000);
        // Read once the old write has surely left the network
        repeat (1400) @(posedge clk_mesh);
        txn = fixed_txn(0, 1'b0, 1, 3, 8'h03, 8'd3);
        masters[0].issue(txn);
        wait_txn(txn, 20000);
        report("write after a tile reset");
        // Timed-out write followed by a new write to the same line
        add_rule(0, 1, 0, 1, FAULT_DELAY, 1150);
        txn = fixed_txn(0, 1'b1, 1, 5, 8'h01, 8'd3);
        txn.allowed = ALLOW_SLVERR;
        masters[0].issue(txn);
        wait_txn(txn, 20000);
        txn = fixed_txn(0, 1'b1, 1, 5, 8'h01, 8'd3);
        masters[0].issue(txn);
        wait_txn(txn, 20000);
        repeat (1400) @(posedge clk_mesh);
        txn = fixed_txn(0, 1'b0, 1, 5, 8'h03, 8'd3);
        masters[0].issue(txn);
        wait_txn(txn, 20000);
        wait_idle(20000);
        report("write after a timed-out write");
      end
      "stale_response": begin
        set_order_config(1500);
        timeouts_expected = 1'b1;
        stale_phase(1'b0, 10, 8'h41, 8'h41, 1, "read");
        stale_phase(1'b1, 12, 8'h42, 8'h43, 2, "write");
        masters[0].issue(fixed_txn(0, 1'b0, 1, 13, 8'h44, 8'd3));
        wait_idle(5000);
        report("stale responses");
      end
      "stale_tile_resets": begin
        ni_txn  old_txn;
        ni_txn  new_txn;
        longint begin_cycle;
        set_order_config(3000);

        // Hold a read at the slave while its tile resets 32 times
        slaves[1].hold_line[10] = 4000;
        begin_cycle = mesh_cycle;
        old_txn = fixed_txn(0, 1'b0, 1, 10, 8'h41, 8'd3);
        masters[0].issue(old_txn);
        repeat (200) @(posedge clk_mesh);
        for (int i = 0; i < 32; i++) begin
          tile_reset(0, 3, 1'b0);
          repeat (120) @(posedge clk_mesh);
        end
        if (mesh_cycle > begin_cycle + 4600) begin
          board.fail($sformatf(
                     "tile resets ended at cycle %0d, after the held read returns", mesh_cycle));
        end

        // Take the old tag again while the old response is still held
        wait_until(begin_cycle + 4600);
        new_txn = fixed_txn(0, 1'b0, 1, 11, 8'h41, 8'd3);
        masters[0].issue(new_txn);
        wait_txn(new_txn, 5000);
        check_okay(new_txn, "new use");
        check_reuse(old_txn, new_txn);
        check_late(0, 1, "32 tile resets");
        wait_idle(5000);
        report("stale response after tile resets");
      end
      "timeout_write_order": begin
        ni_txn txn;
        set_order_config(2000);
        timeouts_expected = 1'b1;

        // The slave holds the timed-out write, the newer write must wait for it
        $display("[%0d] first write held at the slave of tile 1", mesh_cycle);
        slaves[1].hold_line[5] = 2300;
        txn = fixed_txn(0, 1'b1, 1, 5, 8'h01, 8'd3);
        txn.allowed = ALLOW_SLVERR;
        masters[0].issue(txn);
        wait_txn(txn, 5000);
        txn = fixed_txn(0, 1'b1, 1, 5, 8'h01, 8'd3);
        masters[0].issue(txn);
        wait_txn(txn, 5000);
        check_okay(txn, "newer write");
        repeat (3500) @(posedge clk_mesh);
        txn = fixed_txn(0, 1'b0, 1, 5, 8'h03, 8'd3);
        masters[0].issue(txn);
        wait_txn(txn, 5000);
        check_okay(txn, "read back");
        report("write held at the slave");

        // The timed-out write is overtaken in the network and must not be performed
        $display("[%0d] first write delayed in the network", mesh_cycle);
        add_rule(0, 1, 0, 1, FAULT_DELAY, 5000);
        txn = fixed_txn(0, 1'b1, 1, 6, 8'h02, 8'd3);
        txn.allowed = ALLOW_SLVERR;
        masters[0].issue(txn);
        wait_txn(txn, 5000);
        txn = fixed_txn(0, 1'b1, 1, 6, 8'h02, 8'd3);
        masters[0].issue(txn);
        wait_txn(txn, 5000);
        check_okay(txn, "newer write");
        repeat (5500) @(posedge clk_mesh);
        txn = fixed_txn(0, 1'b0, 1, 6, 8'h03, 8'd3);
        masters[0].issue(txn);
        wait_txn(txn, 5000);
        check_okay(txn, "read back");
        if (line_requests(1, 0, 6, 1'b1) != 1) begin
          board.fail(
              $sformatf(
              "%0d writes to line 6 reached the slave, expected 1", line_requests(1, 0, 6, 1'b1)));
        end
        report("write overtaken in the network");

        // A timed-out read overtaken in the network is not performed either
        $display("[%0d] read delayed in the network", mesh_cycle);
        add_rule(0, 1, 0, 0, FAULT_DELAY, 5000);
        txn = fixed_txn(0, 1'b0, 1, 7, 8'h04, 8'd0);
        txn.allowed = ALLOW_SLVERR;
        masters[0].issue(txn);
        wait_txn(txn, 5000);
        txn = fixed_txn(0, 1'b0, 1, 8, 8'h04, 8'd0);
        masters[0].issue(txn);
        wait_txn(txn, 5000);
        check_okay(txn, "newer read");
        repeat (5500) @(posedge clk_mesh);
        if (line_requests(1, 0, 7, 1'b0) != 0) begin
          board.fail($sformatf(
                     "%0d timed-out reads of line 7 reached the slave", line_requests(1, 0, 7, 1'b0)
                     ));
        end
        check_late(0, 3, "order after timeouts");
        wait_idle(5000);
        report("read overtaken in the network");
      end
      "lost_answers": begin
        set_order_config(300);
        timeouts_expected = 1'b1;
        lost_answers();
      end
      "late_window": begin
        set_order_config(2000);
        timeouts_expected = 1'b1;
        late_window();
      end
      "expired_answer": begin
        set_order_config(2000);
        timeouts_expected = 1'b1;
        expired_answer();
      end
      "slave_past_lifetime": begin
        set_order_config(2000);
        timeouts_expected = 1'b1;
        slave_past_lifetime();
      end
      "open_limit": begin
        set_quick_config();
        open_limit();
      end
      "cut_write": cut_injection(1'b0);
      "cut_response": cut_injection(1'b1);
      "stale_write_flit": stale_write_flit(1'b0);
      "stale_write_discard": stale_write_flit(1'b1);
      "mesh_reset_order": begin
        mesh_reset_order(count);
      end
      "mesh_reset_queue": begin
        mesh_reset_queue(count);
      end
      "exclusive_busy": begin
        exclusive_busy(count);
      end
      "mesh_resets_before_w": begin
        mesh_resets_before_w(count);
      end
      default: begin
        $fatal(1, "unknown test %s", test_name);
      end
    endcase
    finish();
  end

endmodule
