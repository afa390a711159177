// Register block testbench

module tb_lnc_regs;
  import lnc_pkg::*;
  import tb_lnc_regs_pkg::*;

  timeunit 1ps; timeprecision 1ps;

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int RANDOM_ACCESSES = 600;
  localparam int EVENT_ROUNDS = 40;
  localparam int RESET_ROUNDS = 40;
  localparam int CLEAR_TRIALS = 6;
  localparam bit [31:0] NI_CLEAR = 32'h0000_00E0;

  tb_lnc_regs_if vif ();
  lnc_cfg_if cfg_bus ();

  int tile_half = 1250;
  int mesh_half = 938;
  int tile_cycles = 0;
  string test_name;
  regs_env env;
  logic [COUNTERS-1:0][31:0] counter_preset;
  logic [COUNTERS-1:0] counter_full_preset;
  logic [COUNTERS-1:0][31:0] counts_seen[longint];

  // Clocks
  initial begin
    vif.clk_tile = 1'b0;
    forever #(tile_half) vif.clk_tile = !vif.clk_tile;
  end

  initial begin
    vif.clk_mesh = 1'b0;
    #(137);
    forever #(mesh_half) vif.clk_mesh = !vif.clk_mesh;
  end

  // Watchdog
  always @(posedge vif.clk_tile) begin
    tile_cycles++;
    if (tile_cycles > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: test %s still running after %0d tile cycles", test_name,
             WATCHDOG_CYCLES);
    end
  end

  assign cfg_bus.events = vif.router_events;
  assign vif.cfg = cfg_bus.cfg;

  lnc_regs #(
      .MESH_X   (MESH_X),
      .MESH_Y   (MESH_Y),
      .FLIT_W   (FLIT_W),
      .NUM_VC   (NUM_VC),
      .NUM_RVC  (NUM_RVC),
      .VC_DEPTH (VC_DEPTH),
      .RVC_DEPTH(RVC_DEPTH)
  ) u_dut (
      .clk_tile        (vif.clk_tile),
      .rst_tile_n      (vif.rst_tile_n),
      .s_apb_psel      (vif.psel),
      .s_apb_penable   (vif.penable),
      .s_apb_pwrite    (vif.pwrite),
      .s_apb_paddr     (vif.paddr),
      .s_apb_pwdata    (vif.pwdata),
      .s_apb_prdata    (vif.prdata),
      .s_apb_pready    (vif.pready),
      .s_apb_pslverr   (vif.pslverr),
      .irq             (vif.irq),
      .clk_mesh        (vif.clk_mesh),
      .rst_mesh_n      (vif.rst_mesh_n),
      .tile            (vif.tile),
      .cfg_bus         (cfg_bus),
      .ni_events       (vif.ni_events),
      .fault_map       (vif.fault_map),
      .router_dead     (vif.router_dead),
      .soft_link_dead  (vif.soft_link_dead),
      .slot_spares_free(vif.slot_spares_free),
      .slot_retired    (vif.slot_retired),
      .slot_port_failed(vif.slot_port_failed),
      .vc_depths       (vif.vc_depths)
  );

  // Record the counter state after every mesh edge
  always @(negedge vif.clk_mesh) begin
    if (env != null && env.recording) begin
      counts_seen[env.mesh_edges] = u_dut.u_file.u_counters.count_q;
    end
  end

  // PREADY and irq stay low in the tile reset
  always @(posedge vif.clk_tile) begin
    if (!vif.rst_tile_n && (vif.pready || vif.irq)) begin
      env.fail("PREADY or irq high during the tile reset");
    end
  end

  // Change clocks between phases
  task automatic new_clocks();
    int tile_next;
    int mesh_next;
    env.random_clocks(tile_next, mesh_next);
    @(negedge vif.clk_tile);
    tile_half = tile_next;
    mesh_half = mesh_next;
  endtask

  // Hold a reset for a number of its own cycles
  task automatic mesh_reset(int cycles);
    @(negedge vif.clk_mesh);
    vif.rst_mesh_n = 1'b0;
    repeat (cycles) @(negedge vif.clk_mesh);
    vif.rst_mesh_n = 1'b1;
  endtask

  task automatic tile_reset(int cycles);
    @(negedge vif.clk_tile);
    vif.rst_tile_n = 1'b0;
    repeat (cycles) @(negedge vif.clk_tile);
    vif.rst_tile_n = 1'b1;
  endtask

  // Wait until the crossing is up after a reset
  task automatic settle();
    repeat (12) @(posedge vif.clk_mesh);
    repeat (12) @(posedge vif.clk_tile);
  endtask

  // Start both domains from reset
  task automatic start();
    vif.rst_tile_n = 1'b0;
    vif.rst_mesh_n = 1'b0;
    env.apb.idle();
    vif.router_events = '0;
    vif.ni_events = '0;
    env.live_reset();
    repeat (8) @(posedge vif.clk_tile);
    repeat (8) @(posedge vif.clk_mesh);
    env.model.reset();
    if ($urandom_range(1)) begin
      @(negedge vif.clk_mesh);
      vif.rst_mesh_n = 1'b1;
      repeat ($urandom_range(6)) @(negedge vif.clk_tile);
      vif.rst_tile_n = 1'b1;
    end else begin
      @(negedge vif.clk_tile);
      vif.rst_tile_n = 1'b1;
      repeat ($urandom_range(6)) @(negedge vif.clk_mesh);
      vif.rst_mesh_n = 1'b1;
    end
    settle();
  endtask

  // Register tests
  task automatic test_access();
    env.check_reset_values();
    new_clocks();
    env.check_access_types();
    new_clocks();
    env.check_errors();
    for (int phase = 0; phase < 3; phase++) begin
      new_clocks();
      env.random_accesses(RANDOM_ACCESSES / 3);
    end
  endtask

  // Set the counters to given values
  // Counters cannot reach saturation through events in a test, so their state
  // is forced between two edges and released. The flag of full upper bits
  // covers the bits above the increment, so it follows INCREMENT_W.
  task automatic preset_values(bit [31:0] values[COUNTERS]);
    @(negedge vif.clk_mesh);
    for (int i = 0; i < COUNTERS; i++) begin
      counter_preset[i] = values[i];
      env.model.count[i] = values[i];
      counter_full_preset[i] = &values[i][31:lnc_regs_pkg::INCREMENT_W];
    end
    force u_dut.u_file.u_counters.count_q = counter_preset;
    force u_dut.u_file.u_counters.upper_full_q = counter_full_preset;
    @(negedge vif.clk_mesh);
    release u_dut.u_file.u_counters.count_q;
    release u_dut.u_file.u_counters.upper_full_q;
  endtask

  // Set counters near their end
  task automatic preset_counters(bit [31:0] base, int spread);
    bit [31:0] values[COUNTERS];
    foreach (values[i]) values[i] = base - 32'($urandom_range(spread));
    preset_values(values);
  endtask

  task automatic read_ni_counters_and_status();
    for (int i = CNT_DECERR; i <= CNT_TIMEOUT; i++) env.read(counter_addr(i));
    env.read(INT_STATUS);
  endtask

  // One cycle with the given NI counts and no other event
  function automatic events_t ni_cycle(int decerr, int slverr, int timeout);
    events_t ev = '{default: 0};
    ev.decerr  = NI_COUNT_W'(decerr);
    ev.slverr  = NI_COUNT_W'(slverr);
    ev.timeout = NI_COUNT_W'(timeout);
    return ev;
  endfunction

  // Walk the NI counters into saturation in large steps
  // The last step of CNT_DECERR lands on 0xFFFF_FFFF, the one of CNT_SLVERR
  // goes past it.
  task automatic saturate_in_steps();
    bit [31:0] values[COUNTERS];
    int step[3];
    int after_full = 0;
    foreach (values[i]) values[i] = 0;
    for (int i = CNT_DECERR; i <= CNT_TIMEOUT; i++) begin
      values[i] = 32'hFFFF_FFFF - 32'($urandom_range(64, 110));
    end
    preset_values(values);
    while (after_full < 2) begin
      for (int i = 0; i < 3; i++) begin
        longint room = 64'hFFFF_FFFF - env.model.count[CNT_DECERR+i];
        step[i] = $urandom_range(12, NI_COUNT_MAX);
        if (i == 0 && room > 0 && room <= NI_COUNT_MAX) step[i] = int'(room);
        if (i == 1 && room > 0 && room < NI_COUNT_MAX) begin
          step[i] = $urandom_range(room + 1, NI_COUNT_MAX);
        end
      end
      env.run_script('{ni_cycle(step[0], step[1], step[2])});
      read_ni_counters_and_status();
      if (env.model.count[CNT_DECERR] == 32'hFFFF_FFFF &&
          env.model.count[CNT_SLVERR] == 32'hFFFF_FFFF &&
          env.model.count[CNT_TIMEOUT] == 32'hFFFF_FFFF) begin
        after_full++;
      end
    end
    env.check_irq("saturation in steps");
    $display("[%0t] NI counters saturated in steps of up to %0d", $time, NI_COUNT_MAX);
  endtask

  // Jump over CNT_THRESHOLD in one step
  // The counter goes from below the threshold to above it without taking its
  // value, and COUNTER_LIMIT must still be raised. A step that stays below
  // must not raise it.
  task automatic threshold_jump(int counter, bit over);
    bit [31:0] values[COUNTERS];
    bit [31:0] threshold = $urandom_range(64, 1 << 20);
    int below = over ? $urandom_range(1, NI_COUNT_MAX - 1) : $urandom_range(2, NI_COUNT_MAX);
    int step = over ? $urandom_range(below + 1, NI_COUNT_MAX) : $urandom_range(1, below - 1);
    int counts[3] = '{0, 0, 0};
    env.write(INT_STATUS, INT_MASK);
    env.write(CNT_THRESHOLD, threshold);
    foreach (values[i]) values[i] = 0;
    values[counter] = threshold - below;
    preset_values(values);
    counts[counter-CNT_DECERR] = step;
    env.run_script('{ni_cycle(counts[0], counts[1], counts[2])});
    if (env.model.status[3] != over) begin
      env.fail($sformatf("model COUNTER_LIMIT %b after a step of %0d from %0d below %h",
                         env.model.status[3], step, below, threshold));
    end
    env.read(counter_addr(counter));
    env.read(INT_STATUS);
    env.check_irq($sformatf("step of %0d from %0d below the threshold", step, below));
  endtask

  // Raise NI_TIMEOUT with counts above 1, with bit 0 clear
  task automatic timeout_counts();
    int counts[3] = '{2, 16, 2 * $urandom_range(1, NI_COUNT_MAX / 2)};
    foreach (counts[i]) begin
      env.write(INT_STATUS, INT_MASK);
      env.run_script('{ni_cycle(0, 0, counts[i])});
      if (!env.model.status[4]) begin
        env.fail($sformatf("model NI_TIMEOUT clear after a count of %0d", counts[i]));
      end
      env.read(counter_addr(CNT_TIMEOUT));
      env.read(INT_STATUS);
      env.check_irq($sformatf("timeout count %0d", counts[i]));
    end
    $display("[%0t] NI_TIMEOUT from counts %0d, %0d and %0d checked", $time, counts[0], counts[1],
             counts[2]);
  endtask

  // Next value of an NI counter from the one before, with no clear
  function automatic bit follows(int counter, longint mesh_edge, int offset);
    longint sum = longint'(counts_seen[mesh_edge-1][counter]) +
        ni_increment(env.applied[mesh_edge-offset], counter);
    return counts_seen[mesh_edge][counter] == sum;
  endfunction

  // Clear the NI counters while each of them counts at least 2 every cycle
  // The clear edge is taken from the counter state, because the synchronizers
  // of the crossing can take one edge more than usual. The state follows the
  // events by a fixed number of edges, which the cycles before the write give.
  task automatic clear_in_counts();
    result_t result;
    bit [31:0] mask = NI_CLEAR | ($urandom & CLEAR_ALL);
    longint first;
    longint access_start;
    longint access_end;
    longint last;
    longint clear_edge[3];
    int offset = -1;
    env.write(CNT_THRESHOLD, 0);
    counts_seen.delete();
    env.applied.delete();

    // Count before, through and after the write
    @(negedge vif.clk_mesh);
    env.recording = 1;
    first = env.mesh_edges + 1;
    env.ni_steady = 1;
    repeat (12) @(posedge vif.clk_mesh);
    repeat ($urandom_range(3)) @(posedge vif.clk_tile);
    access_start = env.mesh_edges;
    env.apb.access(1, CNT_CLEAR, mask, result);
    access_end = env.mesh_edges;
    env.accesses++;
    if (!result.done || result.error) begin
      env.fail($sformatf("CNT_CLEAR write: done %b PSLVERR %b", result.done, result.error));
    end
    repeat (8) @(posedge vif.clk_mesh);
    env.ni_steady = 0;
    repeat (6) @(posedge vif.clk_mesh);
    @(negedge vif.clk_mesh);
    #1;
    env.recording = 0;
    last = env.mesh_edges;

    // Find the delay from the events to the counter state
    for (int d = 0; d < 4 && offset < 0; d++) begin
      bit fits = 1;
      for (longint k = first + 4; k <= access_start; k++) begin
        for (int i = CNT_DECERR; i <= CNT_TIMEOUT; i++) fits &= follows(i, k, d);
      end
      if (fits) offset = d;
    end
    if (offset < 0) begin
      env.fail("NI counters do not follow their counts before CNT_CLEAR");
      return;
    end

    // Find the clear edge and check the count of its cycle was dropped
    for (int i = CNT_DECERR; i <= CNT_TIMEOUT; i++) begin
      int n = i - CNT_DECERR;
      longint total = 0;
      clear_edge[n] = 0;
      for (longint k = first + 4; k <= last && clear_edge[n] == 0; k++) begin
        if (!follows(i, k, offset)) clear_edge[n] = k;
      end
      if (clear_edge[n] == 0) begin
        env.fail($sformatf("counter %0d was not cleared", i));
        continue;
      end
      if (counts_seen[clear_edge[n]][i] != 0) begin
        env.fail($sformatf("counter %0d is %0d at its clear, expected 0 (count %0d in that cycle)",
                           i, counts_seen[clear_edge[n]][i],
                           ni_increment(env.applied[clear_edge[n]-offset], i)));
      end
      if (clear_edge[n] <= access_start || clear_edge[n] > access_end) begin
        env.fail($sformatf("counter %0d cleared at mesh edge %0d, outside the write (%0d to %0d)",
                           i, clear_edge[n], access_start, access_end));
      end
      for (longint k = clear_edge[n] + 1; k <= last; k++) begin
        if (!follows(i, k, offset)) begin
          env.fail($sformatf("counter %0d is %0d after its clear, expected %0d", i,
                             counts_seen[k][i], longint'(counts_seen[k-1][i]) +
                             ni_increment(env.applied[k-offset], i)));
          break;
        end
      end
      for (longint k = clear_edge[n] - offset + 1; k <= last; k++) begin
        total += ni_increment(env.applied[k], i);
      end
      env.model.count[i] = 32'(total);
    end
    if (clear_edge[0] != clear_edge[1] || clear_edge[0] != clear_edge[2]) begin
      env.fail($sformatf("one write cleared the NI counters at edges %0d, %0d and %0d",
                         clear_edge[0], clear_edge[1], clear_edge[2]));
    end

    // Clear the other counters in the mask, which had no event
    for (int i = 0; i < COUNTERS; i++) begin
      if (mask[clear_bit(i)] && (i < CNT_DECERR || i > CNT_TIMEOUT)) env.model.count[i] = 0;
    end
    $display("[%0t] CNT_CLEAR %0d mesh edges into the write dropped counts %0d, %0d and %0d",
             $time, clear_edge[0] - access_start,
             ni_increment(env.applied[clear_edge[0]-offset], CNT_DECERR),
             ni_increment(env.applied[clear_edge[0]-offset], CNT_SLVERR),
             ni_increment(env.applied[clear_edge[0]-offset], CNT_TIMEOUT));
    read_counters_and_status();
  endtask

  task automatic read_counters_and_status();
    for (int i = 0; i < COUNTERS; i++) env.read(counter_addr(i));
    env.read(INT_STATUS);
    env.read(FAULT_STATUS);
  endtask

  task automatic test_counters();
    for (int round = 0; round < EVENT_ROUNDS; round++) begin
      if (round % 10 == 0) new_clocks();
      env.event_percent = $urandom_range(2, 60);
      if ($urandom_range(3) == 0) env.write(CNT_THRESHOLD, $urandom_range(200));
      if ($urandom_range(3) == 0) env.write(INT_ENABLE, $urandom);
      env.event_burst($urandom_range(1, 120));
      read_counters_and_status();
      env.check_irq($sformatf("round %0d after events", round));
      if ($urandom_range(1)) env.write(INT_STATUS, $urandom);
      if ($urandom_range(2) == 0) env.write(CNT_CLEAR, $urandom);
      env.check_irq($sformatf("round %0d after clears", round));
      if (round % 10 == 9) $display("[%0t] %0d event rounds", $time, round + 1);
    end

    // Clear the NI counters in a cycle with counts
    for (int trial = 0; trial < CLEAR_TRIALS; trial++) begin
      if (trial % 2 == 0) new_clocks();
      clear_in_counts();
    end
    env.check_irq("clears with counts");

    // Saturate every counter
    env.write(INT_ENABLE, 32'h1F);
    env.write(INT_STATUS, 32'h1F);
    env.write(CNT_THRESHOLD, 32'hFFFF_FFF0);
    preset_counters(32'hFFFF_FFFF, 40);
    env.event_percent = 80;
    env.event_burst(200);
    read_counters_and_status();
    for (int i = 0; i < COUNTERS; i++) begin
      if (env.model.count[i] != 32'hFFFF_FFFF) begin
        env.fail($sformatf("counter %0d did not reach saturation in the test", i));
      end
    end
    env.check_irq("saturation");
    saturate_in_steps();
    $display("[%0t] saturation checked", $time);

    // A threshold of 0 never raises COUNTER_LIMIT
    env.write(CNT_CLEAR, CLEAR_ALL);
    env.write(INT_STATUS, 32'h1F);
    env.write(CNT_THRESHOLD, 0);
    env.event_percent = 50;
    env.event_burst(100);
    read_counters_and_status();
    if (env.model.status[3]) env.fail("model raised COUNTER_LIMIT with threshold 0");

    // Threshold crossed by a jump of several events
    env.write(CNT_CLEAR, CLEAR_ALL);
    env.write(INT_STATUS, 32'h1F);
    env.write(CNT_THRESHOLD, 3);
    preset_counters(32'd2, 2);
    env.event_burst(20);
    read_counters_and_status();
    env.check_irq("threshold");
    for (int i = CNT_DECERR; i <= CNT_TIMEOUT; i++) begin
      threshold_jump(i, 1);
      threshold_jump(i, 0);
    end
    $display("[%0t] threshold checked", $time);

    // NI_TIMEOUT from counts
    env.write(CNT_CLEAR, CLEAR_ALL);
    env.write(CNT_THRESHOLD, 0);
    timeout_counts();
  endtask

  // Fault state changes raise FAULT_STATUS and, when enabled, irq
  task automatic test_fault();
    env.write(FAULT_ENABLE, 32'h1);
    env.read(FAULT_STATUS);
    env.check_irq("after reset");
    for (int round = 0; round < 20; round++) begin
      if (round % 5 == 0) new_clocks();
      if (round % 4 == 3) begin
        env.live.router_dead = 1'b1;
      end else begin
        env.live.fault_map[$urandom_range(23)] = 1'b1;
      end
      env.drive_live();
      repeat (3) @(posedge vif.clk_mesh);
      env.read(FAULT_MAP);
      env.read(FAULT_STATUS);
      env.check_irq($sformatf("round %0d after a fault", round));
      if ($urandom_range(1)) env.write(FAULT_ENABLE, 32'($urandom_range(1)));
      env.write(FAULT_STATUS, $urandom);
      env.read(FAULT_STATUS);
      env.check_irq($sformatf("round %0d after the clear", round));
      env.write(FAULT_SET, $urandom);
      env.write(FAULT_ENABLE, 32'h1);
    end
    mesh_reset(10);
    env.model.reset();
    env.live_reset();
    settle();
    env.read(FAULT_STATUS);
    env.read(FAULT_MAP);
    env.check_irq("after the mesh reset");
    $display("[%0t] fault state interrupt checked", $time);
  endtask

  // Read every read-write register
  task automatic read_rw();
    foreach (RW_ADDRS[i]) env.read(RW_ADDRS[i]);
    env.read(INT_STATUS);
  endtask

  task automatic write_random_rw(output bit [11:0] addr, output bit [31:0] data);
    addr = RW_ADDRS[$urandom_range($size(RW_ADDRS)-1)];
    data = $urandom;
    if (addr == ROUTE_CFG) data[14:12] = 3'($urandom_range(4));
  endtask

  // Mesh cycles that cover the reset handshake and a few accesses
  function automatic int long_mesh_reset();
    return 40 + 20 * (tile_half / mesh_half + 1);
  endfunction

  // Access during a long mesh reset
  task automatic mesh_reset_access();
    result_t result;
    bit [11:0] addr;
    bit [31:0] data;
    fork
      mesh_reset(long_mesh_reset() + $urandom_range(40));
      begin
        repeat (4) @(posedge vif.clk_mesh);
        repeat (6) @(posedge vif.clk_tile);
        write_random_rw(addr, data);
        env.apb.access($urandom_range(1), addr, data, result);
        if (!result.done || !result.error || result.rdata != 0) begin
          env.fail($sformatf(
                   "access during the mesh reset: done %b PSLVERR %b data %h",
                   result.done,
                   result.error,
                   result.rdata
                   ));
        end
        env.slverr_count += result.error;
        if (result.cycles > 3) begin
          env.fail($sformatf("access during the mesh reset waited %0d cycles", result.cycles));
        end
      end
    join
    env.model.reset();
  endtask

  // Mesh reset while an access waits
  // With no delay the request cannot have reached the mesh side, so PSLVERR
  // is required. Later, an answer from before the reset is also correct.
  task automatic mesh_reset_in_access(int delay);
    result_t result;
    bit [11:0] addr;
    bit [31:0] data;
    bit [31:0] expected;
    bit expected_error;
    bit write = $urandom_range(1);
    write_random_rw(addr, data);
    fork
      env.apb.access(write, addr, data, result);
      begin
        @(posedge vif.clk_tile);
        @(posedge vif.clk_tile);
        #1;
        repeat (delay) @(negedge vif.clk_tile);
        mesh_reset($urandom_range(1, 30));
      end
    join
    env.model.access(write, addr, data, env.live, expected, expected_error);
    if (result.error) env.slverr_count++;
    if (!result.done) env.fail("access at the mesh reset was not answered");
    if (delay == 0 && !result.error) env.fail("access at the start of a mesh reset had no PSLVERR");
    if (result.error && result.rdata != 0) env.fail("PSLVERR with read data");
    if (!result.error && !write && result.rdata != expected) begin
      env.fail($sformatf(
               "read %h before the mesh reset: %h, expected %h", addr, result.rdata, expected));
    end
    env.model.reset();
  endtask

  // Access in the first tile cycle after the mesh reset
  task automatic access_after_mesh_reset(bit late);
    result_t result;
    bit [11:0] addr;
    bit [31:0] data;
    bit [31:0] expected;
    bit expected_error;
    regs_model prior = new();
    write_random_rw(addr, data);
    mesh_reset(long_mesh_reset() + $urandom_range(20));
    env.model.reset();
    if (late) begin
      @(posedge vif.clk_mesh);
      repeat (3) @(posedge vif.clk_tile);
    end
    prior.copy_from(env.model);
    env.model.access(1, addr, data, env.live, expected, expected_error);
    env.apb.access(1, addr, data, result);
    if (result.error) env.slverr_count++;
    if (!result.done) env.fail("access after the mesh reset was not answered");
    if (result.error) begin
      if (late) env.fail("access 1 mesh cycle and 4 tile cycles after the mesh reset had PSLVERR");
      env.model.copy_from(prior);
    end
    env.check_outputs("after the mesh reset");
  endtask

  // Tile reset while a write waits
  task automatic tile_reset_in_access(int delay);
    result_t result;
    bit [11:0] addr;
    bit [31:0] data;
    bit [31:0] rdata;
    bit [31:0] old_value;
    bit [31:0] unused;
    bit unused_error;
    regs_model prior = new();
    regs_model updated = new();
    write_random_rw(addr, data);
    if (addr == INT_ENABLE || addr == FAULT_SET) data = data ^ 32'h0000_001F;
    if (addr == FAULT_ENABLE) data = data ^ 32'h0000_0001;
    prior.copy_from(env.model);
    env.model.access(1, addr, data, env.live, unused, unused_error);
    updated.copy_from(env.model);
    old_value = prior.read_value(addr, env.live, unused_error);
    fork
      env.apb.access(1, addr, data, result);
      begin
        @(posedge vif.clk_tile);
        #1;
        repeat (delay) @(negedge vif.clk_tile);
        tile_reset($urandom_range(1, 12));
      end
    join
    if (result.done && result.error) env.fail("write before the tile reset had PSLVERR");
    if (result.done && !result.error) old_value = updated.read_value(addr, env.live, unused_error);

    // Read back in the first cycle after the reset
    env.apb.access(0, addr, 0, result);
    if (!result.done || result.error) begin
      env.fail($sformatf(
               "read in the first cycle after the tile reset: done %b PSLVERR %b",
               result.done,
               result.error
               ));
    end
    rdata = result.rdata;
    if (rdata == updated.read_value(addr, env.live, unused_error)) begin
      env.model.copy_from(updated);
    end else if (rdata == old_value) begin
      env.model.copy_from(prior);
    end else begin
      env.fail($sformatf(
               "register %h is %h after a tile reset in a write, old %h new %h",
               addr,
               rdata,
               old_value,
               updated.read_value(
                   addr, env.live, unused_error
               )
               ));
    end
    env.check_outputs("after the tile reset");
  endtask

  task automatic test_reset();
    for (int i = 0; i < 4; i++) begin
      new_clocks();
      mesh_reset_access();
      settle();
      read_rw();
    end
    $display("[%0t] accesses during the mesh reset checked", $time);

    for (int round = 0; round < RESET_ROUNDS; round++) begin
      if (round % 8 == 0) new_clocks();
      mesh_reset_in_access(round % 4 == 0 ? 0 : $urandom_range(12));
      settle();
      read_rw();
    end
    $display("[%0t] mesh resets in an access checked", $time);

    for (int round = 0; round < RESET_ROUNDS; round++) begin
      if (round % 8 == 0) new_clocks();
      access_after_mesh_reset(round % 2);
      read_rw();
    end
    $display("[%0t] accesses after the mesh reset checked", $time);

    for (int round = 0; round < RESET_ROUNDS; round++) begin
      if (round % 8 == 0) new_clocks();
      tile_reset_in_access($urandom_range(10));
      read_rw();
    end
    $display("[%0t] tile resets in an access checked", $time);

    // irq through resets
    env.write(INT_ENABLE, 32'h1F);
    env.event_percent = 50;
    env.event_burst(50);
    env.check_irq("before the tile reset");
    tile_reset(5);
    env.check_irq("after the tile reset");
    read_rw();
    mesh_reset(10);
    env.model.reset();
    settle();
    env.check_irq("after the mesh reset");
    read_rw();
    $display("[%0t] irq through resets checked", $time);
  endtask

  initial begin
    vif.rst_tile_n = 1'b0;
    vif.rst_mesh_n = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "access";
    env = new(vif);
    env.apb.idle();
    fork
      env.run_events();
    join_none
    $display("[%0t] test %s starting", $time, test_name);
    new_clocks();
    start();
    case (test_name)
      "access": test_access();
      "counters": test_counters();
      "fault": test_fault();
      "reset": test_reset();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    $display("[%0t] test %s: %0d accesses, %0d with PSLVERR, %0d errors", $time, test_name,
             env.accesses, env.slverr_count, env.errors);
    if (env.errors != 0) $fatal(1, "FAIL regs_%s", test_name);
    $display("PASS regs_%s", test_name);
    $finish;
  end

endmodule
