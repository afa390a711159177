// Slot test engine testbench

module tb_lnc_bist;

  import lnc_pkg::*;
  import lnc_ibuf_pkg::*;
  import tb_lnc_ibuf_pkg::*;

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int MACRO_BITS = 64;
  localparam int MACRO_WORDS = 64;
  localparam int SLICES = (TB_WORD_W + MACRO_BITS - 1) / MACRO_BITS;
  localparam int KIND_BIT = TB_FLIT_W + 1 + slot_check_w(TB_FLIT_W);

  typedef enum int {
    FAULT_STUCK_0,
    FAULT_STUCK_1,
    FAULT_SLOW_RISE,
    FAULT_SLOW_FALL,
    FAULT_COUPLING
  } fault_e;

  logic clk;
  mesh_cfg_t cfg;
  logic event_retired;

  tb_lnc_ibuf_if tb_if (.clk(clk));
  lnc_flit_if #(.FLIT_W(TB_FLIT_W)) in_if ();
  lnc_flit_if #(.FLIT_W(TB_FLIT_W)) out_if ();
  lnc_ivc_if #(.NVC(TB_NVC)) ivc_if ();
  lnc_credit_if credit_if ();
  lnc_credit_if answer_if ();
  lnc_probe_in_if #(.NVC(TB_NVC)) circuit_if ();
  lnc_bist_if #(
      .SLOT_AW(TB_SLOT_AW),
      .WORD_W (TB_WORD_W),
      .NVC    (TB_NVC)
  ) bist_if ();

  lnc_ibuf #(
      .FLIT_W   (TB_FLIT_W),
      .NUM_VC   (TB_NUM_VC),
      .NUM_RVC  (TB_NUM_RVC),
      .VC_DEPTH (TB_VC_DEPTH),
      .RVC_DEPTH(TB_RVC_DEPTH),
      .LOCAL    (TB_LOCAL)
  ) dut (
      .clk            (clk),
      .rst_n          (tb_if.rst_n),
      .in             (in_if),
      .in_route_port  (tb_if.route_port),
      .in_route_switch(tb_if.route_switch),
      .ivc            (ivc_if),
      .circuit        (circuit_if),
      .out            (out_if),
      .credit         (credit_if),
      .answer         (answer_if),
      .bist           (bist_if),
      .vc_room        (tb_if.vc_room[TB_NVC-1:0]),
      .event_corrected(tb_if.event_corrected),
      .event_poisoned (tb_if.event_poisoned),
      .port_failed    (tb_if.port_failed)
  );

  lnc_bist #(
      .FLIT_W   (TB_FLIT_W),
      .NUM_VC   (TB_NUM_VC),
      .NUM_RVC  (TB_NUM_RVC),
      .VC_DEPTH (TB_VC_DEPTH),
      .RVC_DEPTH(TB_RVC_DEPTH),
      .LOCAL    (TB_LOCAL)
  ) engine (
      .clk          (clk),
      .rst_n        (tb_if.rst_n),
      .cfg          (cfg),
      .bist         (bist_if),
      .event_retired(event_retired)
  );

  // Show the recalled credits the pool takes
  assign tb_if.yield_valid = dut.yield_valid;
  assign tb_if.yield_vc = dut.yield_vc;
  assign tb_if.recall_lent = dut.u_pool.recall_lent;

  tb_ibuf_env env;
  string test_name;
  string full_name;

  // Fault state, shared with the per-slot force blocks
  bit fault_on;
  int fault_slot;
  int fault_bit;
  bit fault_in_side;
  fault_e fault_kind;
  int aggressor_slot;
  logic stored_bit;
  logic [TB_WORD_W-1:0] shadow_word;
  logic [SIDE_W-1:0] shadow_side;
  logic [TB_WORD_W-1:0] forced_word;
  logic [SIDE_W-1:0] forced_side;
  logic [SLICES*MACRO_BITS-1:0] forced_padded;
  logic [SLICES*MACRO_BITS-1:0] shadow_padded;
  event fault_changed;

  // Engine progress
  int tests_started;
  int take_started;
  int take_longest;
  int takes_cancelled;
  int retirements;
  int last_retired_slot;
  int last_retired_cycle;
  bit last_retired_descending;
  int cycle;
  logic take_valid_q;
  int excited_ascending;

  // Generate the clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Stop a hung test
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "FAIL %s: watchdog after %0d cycles", full_name, WATCHDOG_CYCLES);
  end

  // Count tests and retirements
  always @(posedge clk) begin
    cycle++;
    take_valid_q <= bist_if.take_valid;
    if (tb_if.rst_n && bist_if.take_valid && !take_valid_q) begin
      tests_started++;
      take_started = cycle;
    end
    if (tb_if.rst_n && bist_if.take_valid && bist_if.take_done) begin
      if (cycle - take_started > take_longest) take_longest = cycle - take_started;
      if (bist_if.take_cancel) takes_cancelled++;
    end
    if (tb_if.rst_n && bist_if.retire_valid && bist_if.retire_done) begin
      retirements++;
      last_retired_slot = int'(bist_if.retire_slot);
      last_retired_cycle = cycle;
      last_retired_descending = engine.descending_q;
      $display("[%0d] slot %0d retired, %0d spares free, %0s pass", cycle, bist_if.retire_slot,
               bist_if.spares_free, engine.descending_q ? "descending" : "ascending");
    end
  end

  // Form the forced contents of the faulty slot
  // The testbench keeps the word that the slot would hold and replaces one bit
  // by the value of the fault, so every other bit behaves as written.
  always_comb begin
    forced_word = shadow_word;
    forced_side = shadow_side;
    if (fault_in_side) forced_side[fault_bit] = stored_bit;
    else forced_word[fault_bit] = stored_bit;
    forced_padded = '0;
    forced_padded[TB_WORD_W-1:0] = forced_word;
    shadow_padded = '0;
    shadow_padded[TB_WORD_W-1:0] = shadow_word;
  end

  // Follow the writes into the faulty slot and the aggressor
  always @(posedge clk) begin
    logic written_bit;
    if (fault_on && dut.ram_write_en && int'(dut.ram_write_slot) == fault_slot) begin
      shadow_word <= dut.ram_write_data;
      shadow_side <= dut.side_write_data;
      written_bit = fault_in_side ? dut.side_write_data[fault_bit] : dut.ram_write_data[fault_bit];
      unique case (fault_kind)
        FAULT_STUCK_0: stored_bit <= 1'b0;
        FAULT_STUCK_1: stored_bit <= 1'b1;
        FAULT_SLOW_RISE: stored_bit <= stored_bit & written_bit;
        FAULT_SLOW_FALL: stored_bit <= stored_bit | written_bit;
        default: stored_bit <= written_bit;
      endcase
    end

    // Flip the victim on a rising aggressor bit written through the test port
    if (fault_on && fault_kind == FAULT_COUPLING && dut.access_write_go &&
        int'(bist_if.access_slot) == aggressor_slot) begin
      if (fault_in_side ? (!aggressor_side_bit() && bist_if.access_side_wdata[fault_bit])
                        : (!aggressor_word_bit() && bist_if.access_wdata[fault_bit])) begin
        stored_bit <= !stored_bit;
        if (!engine.descending_q) excited_ascending++;
      end
    end
  end

  // Read the aggressor's stored bit
  function automatic logic aggressor_word_bit();
    logic value;
    value = 1'b0;
    for (int s = 0; s < TB_SLOTS; s++) begin
      if (s == aggressor_slot) value = slot_word(s) >> fault_bit;
    end
    return value;
  endfunction

  function automatic logic aggressor_side_bit();
    return dut.side_q[aggressor_slot][fault_bit];
  endfunction

  // Read a slot word from the RAM model
  function automatic logic [TB_WORD_W-1:0] slot_word(int slot);
    logic [SLICES*MACRO_BITS-1:0] padded;
    padded = '0;
`ifdef IBUF_TB_FLOPS
    padded[TB_WORD_W-1:0] = dut.u_ram.g_flops.memory[slot];
`else
    for (int k = 0; k < SLICES; k++) begin
      padded[k*MACRO_BITS+:MACRO_BITS] = macro_word(slot, k);
    end
`endif
    return padded[TB_WORD_W-1:0];
  endfunction

`ifndef IBUF_TB_FLOPS
  logic [MACRO_BITS-1:0] macro_words[TB_SLOTS][SLICES];

  for (genvar s = 0; s < TB_SLOTS; s++) begin : g_macro_read
    for (genvar k = 0; k < SLICES; k++) begin : g_slice
      assign macro_words[s][k] = dut.u_ram.g_macros.g_bank[s/MACRO_WORDS].g_slice[k].u_macro.memory[s%MACRO_WORDS];
    end
  end

  function automatic logic [MACRO_BITS-1:0] macro_word(int slot, int slice);
    return macro_words[slot][slice];
  endfunction
`endif

  // Force the faulty slot, one block per slot
  // A cleared fault leaves the word as written, so that a later fault in the
  // same slot is a single error again.
  for (genvar s = 0; s < TB_SLOTS; s++) begin : g_fault
    bit side_forced;
    bit word_forced;

    always @(fault_changed) begin
      if (fault_on && fault_slot == s && fault_in_side) begin
        force dut.side_q[s] = forced_side;
        side_forced = 1'b1;
      end else if (side_forced) begin
        release dut.side_q[s];
        dut.side_q[s] = shadow_side;
        side_forced   = 1'b0;
      end
`ifdef IBUF_TB_FLOPS
      if (fault_on && fault_slot == s && !fault_in_side) begin
        force dut.u_ram.g_flops.memory[s] = forced_word;
        word_forced = 1'b1;
      end else if (word_forced) begin
        release dut.u_ram.g_flops.memory[s];
        dut.u_ram.g_flops.memory[s] = shadow_word;
        word_forced = 1'b0;
      end
`endif
    end

`ifndef IBUF_TB_FLOPS
    for (genvar k = 0; k < SLICES; k++) begin : g_slice
      bit slice_forced;

      always @(fault_changed) begin
        if (fault_on && fault_slot == s && !fault_in_side) begin
          force dut.u_ram.g_macros.g_bank[s/MACRO_WORDS].g_slice[k].u_macro.memory[s%MACRO_WORDS] =
              forced_padded[k*MACRO_BITS+:MACRO_BITS];
          slice_forced = 1'b1;
        end else if (slice_forced) begin
          release dut.u_ram.g_macros.g_bank[s/MACRO_WORDS].g_slice[k].u_macro.memory[s%MACRO_WORDS];
          dut.u_ram.g_macros.g_bank[s/MACRO_WORDS].g_slice[k].u_macro.memory[s%MACRO_WORDS] =
              shadow_padded[k*MACRO_BITS+:MACRO_BITS];
          slice_forced = 1'b0;
        end
      end
    end
`endif
  end

  // Place one fault
  task automatic inject(fault_e kind, int slot, int bit_index, bit in_side, int aggressor);
    shadow_word = slot_word(slot);
    shadow_side = dut.side_q[slot];
    fault_kind = kind;
    fault_slot = slot;
    fault_bit = bit_index;
    fault_in_side = in_side;
    aggressor_slot = aggressor;
    stored_bit = in_side ? shadow_side[bit_index] : shadow_word[bit_index];
    if (kind == FAULT_STUCK_0) stored_bit = 1'b0;
    if (kind == FAULT_STUCK_1) stored_bit = 1'b1;
    fault_on = 1'b1;
    ->fault_changed;
    $display("[%0d] %s fault in slot %0d, %s bit %0d%s", cycle, kind.name(), slot,
             in_side ? "sideband" : "word", bit_index, (kind == FAULT_COUPLING) ? $sformatf
             (", aggressor slot %0d", aggressor) : "");
  endtask

  task automatic clear_fault();
    fault_on = 1'b0;
    ->fault_changed;
  endtask

  // Pick a random bit of a slot, in the RAM word or the sideband
  task automatic random_bit(output int bit_index, output bit in_side);
    in_side   = ($urandom_range(3, 0) == 0);
    bit_index = in_side ? $urandom_range(SIDE_W - 1, 0) : $urandom_range(TB_WORD_W - 1, 0);
  endtask

  // Wait for the retirement of one slot, within one sweep of the pool
  // A sweep is one ascending and one descending pass, 2 * (slots - 1) tests,
  // and the test that runs when the fault appears may miss it.
  task automatic expect_retired(int slot, string label, int sweeps = 1);
    int started;
    int limit;
    int seen;
    started = tests_started;
    limit = sweeps * 2 * (TB_SLOTS - 1) + 2;
    seen = retirements;
    while (retirements == seen && tests_started - started <= limit && !tb_if.port_failed) begin
      env.step();
    end
    if (retirements == seen) begin
      env.fail($sformatf("%s: slot %0d not retired within %0d tests", label, slot, limit));
    end else if (last_retired_slot != slot) begin
      env.fail($sformatf("%s: slot %0d retired, expected %0d", label, last_retired_slot, slot));
    end else begin
      $display("[%0d] %s: found after %0d tests", cycle, label, tests_started - started);
    end
  endtask

  // Stuck-at and transition faults in random bits of random slots
  task automatic test_faults(int faults);
    int slot;
    int bit_index;
    bit in_side;
    fault_e kind;
    for (int k = 0; k < faults; k++) begin
      env.run($urandom_range(300, 20));
      do slot = $urandom_range(TB_SLOTS - 1, 0); while (engine.retired_q[slot]);
      random_bit(bit_index, in_side);
      kind = fault_e'($urandom_range(int'(FAULT_SLOW_FALL), int'(FAULT_STUCK_0)));
      inject(kind, slot, bit_index, in_side, -1);
      expect_retired(slot, $sformatf("fault %0d", k + 1));
      clear_fault();
      env.report($sformatf("fault %0d", k + 1));
    end
    env.drain(4000);
  endtask

  // Retire slots until the VCs shrink, then fail the port
  task automatic test_exhaust();
    int slot;
    int bit_index;
    bit in_side;
    int shrinks;
    int used_vc;
    int ring_vcs;
    ring_vcs = env.ring_vcs();
    while (TB_SLOTS - int'(bist_if.retired) > ring_vcs) begin
      env.run($urandom_range(100, 10));
      do slot = $urandom_range(TB_SLOTS - 1, 0); while (engine.retired_q[slot]);
      random_bit(bit_index, in_side);
      inject(FAULT_STUCK_1, slot, bit_index, in_side, -1);
      expect_retired(slot, $sformatf("retirement %0d", int'(bist_if.retired) + 1), 3);
      clear_fault();
      if (env.errors != 0) break;
      env.report($sformatf("%0d retired, spares free %0d", bist_if.retired, bist_if.spares_free));
    end
    shrinks = env.count_shrinks + env.count_yields_taken - env.count_grows;
    if (shrinks <= 0) env.fail("no VC shrank for good");
    for (int v = 0; v < TB_NVC; v++) begin
      if (nominal_entries(v) > 0 && (bist_if.depths[v] == '0 || dut.ring_size[v] == '0)) begin
        env.fail($sformatf("VC %0d has no slot left", v));
      end
    end
    env.report("one healthy slot per VC");

    // Break a slot in service and expect the port to fail
    do begin
      used_vc = $urandom_range(TB_NVC - 1, 0);
    end while (nominal_entries(
        used_vc
    ) == 0);
    slot = int'(dut.entry_slot[used_vc][dut.read_index[used_vc]]);
    env.port_failed_expected = 1'b1;
    env.port_failed_cycle = 1 << 30;
    inject(FAULT_STUCK_1, slot, 3, 1'b0, -1);
    for (int v = 0; v < TB_NVC; v++) env.write_enable[v] = (v == used_vc);
    env.write_percent = 80;
    env.read_percent  = 80;
    while (!tb_if.port_failed && env.count_corrected < 1000) env.step();
    if (!tb_if.port_failed) env.fail("port did not fail with a bad slot it could not replace");
    env.report("port failed");
    env.port_failed_cycle = env.cycle;
    clear_fault();
    env.drain(4000);
  endtask

  // A coupling fault that only the descending pass can see
  // The victim lies above its aggressor, and the aggressor is excited only by
  // the engine's own writes, so traffic does not reveal it.
  task automatic test_coupling();
    int aggressor;
    int bit_index;
    bit in_side;

    // Place the aggressor ahead of the ascending sweep
    while (engine.descending_q || int'(engine.sweep_slot_q) > TB_SLOTS / 2) env.step();
    aggressor = $urandom_range(TB_SLOTS - 3, int'(engine.sweep_slot_q) + 2);
    random_bit(bit_index, in_side);
    inject(FAULT_COUPLING, aggressor + 1, bit_index, in_side, aggressor);
    expect_retired(aggressor + 1, "coupling");
    if (retirements != 0 && !last_retired_descending) begin
      env.fail("coupling fault found in an ascending pass");
    end
    if (excited_ascending == 0) env.fail("the ascending pass never excited the coupling fault");
    $display("excited %0d times in the ascending pass without being found", excited_ascending);
    clear_fault();
    env.drain(4000);
  endtask

  // Break the slot that holds the only flit of a VC, a tail
  task automatic test_tail();
    int slot;
    int vc;
    bit in_side;
    int bit_index;
    for (int round = 0; round < 3; round++) begin
      do vc = $urandom_range(TB_NVC - 1, 0); while (nominal_entries(vc) == 0);

      // Leave a tail alone in the VC
      do begin
        env.close_packets(400);
        env.write_percent = 0;
        env.read_enable[vc] = 1'b1;
        env.read_percent = 100;
        while (env.fifo[vc].size() != 0) env.step();
        for (int v = 0; v < TB_NVC; v++) env.write_enable[v] = (v == vc);
        env.read_enable[vc] = 1'b0;
        env.max_packet = 3;
        env.write_percent = 100;
        do env.step(); while (env.packet_left[vc] != 0);
        env.write_percent   = 0;
        env.read_enable[vc] = 1'b1;
        while (env.fifo[vc].size() > 1) env.step();
        env.read_enable[vc] = 1'b0;
      end while (env.fifo[vc][0].kind != FLIT_TAIL);
      env.run(2);

      // Break a bit of its slot and read it later
      slot = int'(dut.front_slot[vc]);
      $display("[%0d] tail alone in VC %0d, slot %0d", cycle, vc, slot);
      random_bit(bit_index, in_side);
      inject(fault_e'($urandom_range(1, 0)), slot, bit_index, in_side, -1);
      env.run(200);
      env.read_enable[vc] = 1'b1;
      env.read_percent = 100;
      while (env.fifo[vc].size() != 0) env.step();
      for (int v = 0; v < TB_NVC; v++) env.write_enable[v] = (nominal_entries(v) > 0);
      env.write_percent = 50;
      env.read_percent  = 60;
      expect_retired(slot, $sformatf("tail round %0d", round + 1));
      clear_fault();
      env.report($sformatf("tail round %0d", round + 1));
    end
    env.drain(4000);
  endtask

  // Lend slots to idle VCs once the spares are in use, then disable the test
  // while a take waits on a port without traffic
  localparam int IDLE_TAKE_BOUND = 20;

  task automatic test_idle();
    int slot;
    int busy_vc;
    int started;
    int spares_expected;

    // Use up a spare for good
    do slot = $urandom_range(TB_SLOTS - 1, 0); while (engine.retired_q[slot]);
    inject(FAULT_STUCK_1, slot, $urandom_range(TB_WORD_W - 1, 0), 1'b0, -1);
    expect_retired(slot, "first retirement");
    clear_fault();

    // Sweep the pool with traffic on one VC only
    do busy_vc = $urandom_range(TB_NVC - 1, 0); while (nominal_entries(busy_vc) < 2);
    env.close_packets(400);
    for (int v = 0; v < TB_NVC; v++) env.write_enable[v] = (v == busy_vc);
    env.write_percent = 60;
    env.read_percent = 70;
    take_longest = 0;
    takes_cancelled = 0;
    started = tests_started;
    while (tests_started - started < 2 * (TB_SLOTS - 1)) env.step();
    env.report($sformatf(
               "sweep with traffic on VC %0d only, longest take %0d cycles, %0d cancelled",
               busy_vc,
               take_longest,
               takes_cancelled
               ));
    if (takes_cancelled != 0)
      env.fail($sformatf("%0d takes cancelled with one busy VC", takes_cancelled));

    // Sweep again with no traffic at all, lending by recall
    env.close_packets(400);
    env.write_percent = 0;
    env.drain(4000);
    take_longest = 0;
    takes_cancelled = 0;
    started = tests_started;
    while (tests_started - started < 2 * (TB_SLOTS - 1)) env.step();
    env.report($sformatf(
               "sweep without traffic, longest take %0d cycles, %0d cancelled",
               take_longest,
               takes_cancelled
               ));
    if (!TB_LOCAL && (takes_cancelled != 0 || take_longest > IDLE_TAKE_BOUND)) begin
      env.fail(
          $sformatf(
          "takes without traffic: longest %0d cycles, %0d cancelled", take_longest, takes_cancelled
          ));
    end

    // Hold the sender's answers and wait for a take that cannot find a lender
    env.answer_enable = 1'b0;
    while (!(bist_if.take_valid && cycle - take_started > 100 && bist_if.spares_free == '0))
      env.step();
    $display("[%0d] take of slot %0d waits with no traffic", cycle, bist_if.take_slot);
    cfg.bist_enable = 1'b0;
    started = cycle;
    while (bist_if.take_valid && cycle - started < 20) env.step();
    if (bist_if.take_valid) env.fail("take still waits 20 cycles after the test was disabled");
    while (engine.previous_valid_q && cycle - started < 400) env.step();
    env.run(4);
    spares_expected = SPARE_SLOTS - int'(bist_if.retired);
    if (engine.previous_valid_q || int'(bist_if.spares_free) != spares_expected) begin
      env.fail($sformatf(
               "spares_free %0d %0d cycles after the test was disabled, expected %0d",
               bist_if.spares_free,
               cycle - started,
               spares_expected
               ));
    end
    $display("[%0d] spares free %0d, %0d cycles after the test was disabled", cycle,
             bist_if.spares_free, cycle - started);
    env.answer_enable = 1'b1;
    cfg.bist_enable   = 1'b1;
    for (int v = 0; v < TB_NVC; v++) env.write_enable[v] = (nominal_entries(v) > 0);
    env.write_percent = 50;
    env.run(500);
    env.drain(4000);
  endtask

  // Hold, release and rewind with the engine running
  task automatic test_circuit(int rounds);
    int vc;
    env.max_packet   = 6;
    env.peek_percent = 10;
    for (int round = 0; round < rounds; round++) begin
      do vc = $urandom_range(TB_NVC - 1, 0); while (nominal_entries(vc) == 0);
      while (!((env.fifo[vc].size() != 0 && env.fifo[vc][0].kind[0]) ||
               (env.fifo[vc].size() == 0 && env.packet_left[vc] == 0))) begin
        env.step();
      end
      env.hold[vc] = 1'b1;
      env.run($urandom_range(80, 5));
      if ($urandom_range(1, 0) == 1) begin
        env.rewind_request = vc;
        env.run($urandom_range(40, 1));
      end
      env.release_request = vc;
      env.run($urandom_range(20, 1));
      if (round % 20 == 19) begin
        env.report($sformatf(
                   "round %0d: tests %0d rewinds %0d", round + 1, tests_started, env.count_rewinds
                   ));
      end
    end
    env.peek_percent = 0;
    env.drain(4000);
    if (tests_started < 20) env.fail("the engine ran fewer than 20 tests");
  endtask

  initial begin
    int period;
    int retention;
    if (!$value$plusargs("test=%s", test_name)) test_name = "faults";
    if (!$value$plusargs("period=%d", period)) period = 48;
    if (!$value$plusargs("retention=%d", retention)) retention = 4;
    full_name = {"bist_", TB_CONFIG, test_name};
    fault_on = 1'b0;
    tests_started = 0;
    take_started = 0;
    take_longest = 0;
    takes_cancelled = 0;
    retirements = 0;
    excited_ascending = 0;
    cycle = 0;
    cfg = MESH_CFG_RESET;
    cfg.bist_enable = 1'b1;
    cfg.bist_period = 16'(period);
    cfg.bist_retention = 8'(retention);
    env = new(in_if, out_if, ivc_if, credit_if, answer_if, bist_if, tb_if, circuit_if);
    env.engine = 1'b1;
    $display("test %s: %0d VCs, %0d slots, word %0d bits, period %0d, retention %0d", test_name,
             TB_NVC, TB_SLOTS, TB_WORD_W, period, retention);
    env.reset_dut(4);
    env.write_percent = 50;
    env.read_percent  = 60;
    env.run(200);
    unique case (test_name)
      "faults": test_faults(4);
      "exhaust": test_exhaust();
      "coupling": test_coupling();
      "tail": test_tail();
      "circuit": test_circuit(100);
      "idle": test_idle();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    env.report($sformatf("end, %0d tests, %0d retired", tests_started, retirements));
    if (dut.u_chk.failures != 0 || engine.u_chk.failures != 0) begin
      $fatal(1, "FAIL %s: %0d assertion failures", full_name,
             dut.u_chk.failures + engine.u_chk.failures);
    end
    if (env.count_poisoned != 0)
      $fatal(1, "FAIL %s: %0d flits poisoned", full_name, env.count_poisoned);
    if (env.errors != 0) $fatal(1, "FAIL %s: %0d errors", full_name, env.errors);
    $display("PASS %s", full_name);
    $finish;
  end

endmodule
