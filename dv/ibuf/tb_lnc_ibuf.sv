// Slot pool testbench

module tb_lnc_ibuf;

  import lnc_pkg::*;
  import lnc_ibuf_pkg::*;
  import tb_lnc_ibuf_pkg::*;

  localparam int WATCHDOG_CYCLES = 600000;
  localparam int FORCED_SLOT = 2;
  localparam int FORCED_BIT_A = 5;
  localparam int FORCED_BIT_B = 40;
  localparam int KIND_BIT = TB_FLIT_W + 1 + slot_check_w(TB_FLIT_W);
  localparam int MACRO_BITS = 64;

  logic clk;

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

  // Show the redirection table to the model
  always_comb begin
    tb_if.entry_on   = '0;
    tb_if.entry_slot = '0;
    for (int v = 0; v < TB_NVC; v++) begin
      for (int i = 0; i < DEPTH_MAX; i++) begin
        tb_if.entry_on[v][i]   = dut.entry_on[v][i];
        tb_if.entry_slot[v][i] = 8'(dut.entry_slot[v][i]);
      end
    end
  end

  // Show the recalled credits the pool takes
  assign tb_if.yield_valid = dut.yield_valid;
  assign tb_if.yield_vc = dut.yield_vc;
  assign tb_if.recall_lent = dut.u_pool.recall_lent;

  tb_ibuf_env env;
  string test_name;
  string full_name;
  int swap_with_write;
  int swap_onto_write;
  int insert_with_write;

  // Generate the clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Stop a hung test
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: test %s still running after %0d cycles", test_name, WATCHDOG_CYCLES);
  end

  // Count swaps that meet a write on the same VC
  always @(posedge clk) begin
    if (tb_if.rst_n && dut.ring_op == RING_SWAP && in_if.valid && in_if.sb.vc == dut.ring_vc) begin
      swap_with_write++;
      if (dut.ring_vc == '0 &&
          dut.g_vc[0].g_ring.u_vc.next_q[dut.write_index[0]] == dut.ring_index) begin
        swap_onto_write++;
      end
    end
  end

  // Count inserts that meet a write on the same VC
  always @(posedge clk) begin
    if (tb_if.rst_n && dut.ring_op == RING_INSERT && in_if.valid && in_if.sb.vc == dut.ring_vc) begin
      insert_with_write++;
    end
  end

  // Force and release stuck bits in one slot word
  // The head bit of the first kind copy is also stuck at one, which the majority
  // must outvote on every body and tail flit.
  task automatic force_bits(int bits);
`ifdef IBUF_TB_FLOPS
    force dut.u_ram.g_flops.memory[FORCED_SLOT][KIND_BIT] = 1'b1;
    force dut.u_ram.g_flops.memory[FORCED_SLOT][FORCED_BIT_A] = 1'b1;
    if (bits == 2) force dut.u_ram.g_flops.memory[FORCED_SLOT][FORCED_BIT_B] = 1'b0;
`else
    force dut.u_ram.g_macros.g_bank[0].g_slice[KIND_BIT/MACRO_BITS].u_macro.memory[FORCED_SLOT][KIND_BIT%MACRO_BITS] = 1'b1;
    force dut.u_ram.g_macros.g_bank[0].g_slice[0].u_macro.memory[FORCED_SLOT][FORCED_BIT_A] = 1'b1;
    if (bits == 2) begin
      force dut.u_ram.g_macros.g_bank[0].g_slice[0].u_macro.memory[FORCED_SLOT][FORCED_BIT_B] = 1'b0;
    end
`endif
    env.forced_slot = FORCED_SLOT;
    env.forced_bits.delete();
    env.forced_value.delete();
    env.forced_bits.push_back(FORCED_BIT_A);
    env.forced_value.push_back(1'b1);
    if (bits == 2) begin
      env.forced_bits.push_back(FORCED_BIT_B);
      env.forced_value.push_back(1'b0);
    end
  endtask

  task automatic release_bits();
`ifdef IBUF_TB_FLOPS
    release dut.u_ram.g_flops.memory[FORCED_SLOT][KIND_BIT];
    release dut.u_ram.g_flops.memory[FORCED_SLOT][FORCED_BIT_A];
    release dut.u_ram.g_flops.memory[FORCED_SLOT][FORCED_BIT_B];
`else
    release dut.u_ram.g_macros.g_bank[0].g_slice[KIND_BIT/MACRO_BITS].u_macro.memory[FORCED_SLOT][KIND_BIT%MACRO_BITS];
    release dut.u_ram.g_macros.g_bank[0].g_slice[0].u_macro.memory[FORCED_SLOT][FORCED_BIT_A];
    release dut.u_ram.g_macros.g_bank[0].g_slice[0].u_macro.memory[FORCED_SLOT][FORCED_BIT_B];
`endif
    env.forced_slot = -1;
  endtask

  // Wait until the queued commands are done
  task automatic settle(int limit);
    int waited;
    waited = 0;
    while (env.busy() && waited < limit) begin
      env.step();
      waited++;
    end
    if (env.busy()) env.fail("service commands did not finish");
  endtask

  // Random traffic with random service commands
  task automatic test_random(int rounds);
    int slot;
    int retired;
    retired = 0;
    for (int round = 0; round < rounds; round++) begin
      env.write_percent = $urandom_range(90, 20);
      env.read_percent = $urandom_range(90, 20);
      env.max_packet = $urandom_range(6, 1);
      env.run($urandom_range(300, 50));
      unique case ($urandom_range(
          5, 0
      ))
        0, 1: begin
          slot = env.random_used_slot($urandom_range(TB_NVC - 1, 0));
          if (slot >= 0) begin
            env.queue_command(COMMAND_TAKE, slot);
            env.queue_raw(1'b1, slot);
            env.queue_raw(1'b0, slot);
          end
        end
        2: begin
          slot = env.random_slot_in(SLOT_SPARE);
          if (slot >= 0) env.queue_command(COMMAND_TAKE, slot);
        end
        3, 4: begin
          slot = env.random_slot_in(SLOT_OUT);
          if (slot >= 0) env.queue_command(COMMAND_RETURN, slot);
        end
        default: begin
          slot = env.random_slot_in(SLOT_OUT);
          if (slot >= 0 && retired < 4) begin
            env.queue_command(COMMAND_RETIRE, slot);
            retired++;
          end
        end
      endcase
      if (round % 20 == 19) env.report($sformatf("round %0d", round + 1));
    end
    settle(40000);
    env.drain(4000);
  endtask

  // Back-to-back short packets with changing routes on every VC
  task automatic test_routes(int cycles);
    env.max_packet = 2;
    env.write_percent = 100;
    env.read_percent = 70;
    env.switch_percent = 30;
    for (int chunk = 0; chunk < cycles / 1000; chunk++) begin
      env.run(1000);
      env.report($sformatf("chunk %0d", chunk + 1));
    end
    env.drain(4000);
  endtask

  // Line a write up with the swap of the entry it is about to use
  task automatic test_swap_race();
    int entries;
    int target;
    entries = nominal_entries(0);
    for (int offset = 0; offset < 4; offset++) begin
      for (int delay = 0; delay < 4; delay++) begin
        env.reset_dut(3);
        for (int v = 0; v < TB_NVC; v++) begin
          env.write_enable[v] = (v == 0);
          env.read_enable[v]  = (v == 0);
        end
        env.max_packet = 3;
        env.read_percent = 100;
        env.write_percent = 100;
        while (env.writes_per_vc[0] < offset + delay) env.step();
        env.read_percent  = 0;
        env.write_percent = 0;
        env.run(2);
        target = first_slot(0) + (env.writes_per_vc[0] + offset) % entries;
        env.queue_command(COMMAND_TAKE, target);
        env.run(delay);
        env.write_percent = 100;
        env.read_percent  = 100;
        settle(200);
        env.run(20);
        env.drain(200);
        env.queue_command(COMMAND_RETURN, target);
        settle(200);
        env.report($sformatf("offset %0d delay %0d", offset, delay));
      end
    end
    if (swap_onto_write == 0) env.fail("no swap met a write moving onto the swapped entry");
    $display("swaps with a write on the VC %0d, onto the write entry %0d", swap_with_write,
             swap_onto_write);
  endtask

  // Take the entry an idle VC is parked on, with and without a spare
  task automatic test_parked();
    int entries;
    int target;
    entries = nominal_entries(0);
    for (int writes = 0; writes < 2 * entries; writes++) begin
      env.reset_dut(3);
      for (int v = 0; v < TB_NVC; v++) begin
        env.write_enable[v] = (v == 0);
      end
      env.write_percent = 100;
      env.read_percent  = 100;
      while (env.writes_per_vc[0] < writes) env.step();
      env.drain(100);
      env.write_percent = 0;
      env.read_percent  = 0;
      if (writes % 2 == 1) begin
        env.queue_command(COMMAND_TAKE, TB_SLOTS - 2);
        env.queue_command(COMMAND_TAKE, TB_SLOTS - 1);
        settle(20);
        env.write_percent = 100;
        env.max_packet = 1;
        while (env.fifo[0].size() < 1) env.step();
        env.write_percent = 0;
      end
      target = first_slot(0) + env.writes_per_vc[0] % entries;
      env.queue_command(COMMAND_TAKE, target);
      env.run(4);
      env.read_percent = 100;
      settle(12);
      env.queue_command(COMMAND_RETURN, target);
      settle(12);
      env.report($sformatf(
                 "parked after %0d writes, %s", writes, (writes % 2 == 1) ? "no spare" : "spare"));
    end
  endtask

  // Swap the last slot of a VC while writes arrive at random
  task automatic test_alone(int rounds);
    int slot;
    env.favored_vc = 0;
    env.favored_percent = 50;
    env.write_percent = 0;
    env.queue_command(COMMAND_TAKE, TB_SLOTS - 2);
    env.queue_command(COMMAND_TAKE, TB_SLOTS - 1);
    settle(100);
    env.write_percent = 60;
    env.read_percent = 100;
    env.max_packet = 2;
    while (env.ring_size(
        0
    ) > 1) begin
      env.queue_command(COMMAND_TAKE, env.random_used_slot(0));
      settle(2000);
    end
    for (int round = 0; round < rounds; round++) begin
      slot = env.random_used_slot(0);
      env.queue_command(COMMAND_TAKE, slot);
      settle(2000);
      env.queue_command(COMMAND_RETURN, slot);
      settle(2000);
      env.queue_command(COMMAND_TAKE, env.random_used_slot(0));
      settle(2000);
      if (round % 8 == 7) env.report($sformatf("round %0d", round + 1));
    end
    env.drain(2000);
  endtask

  // Withhold a credit at every occupancy, then grow again
  // The sender holds its answers, so the VC lends by SHRINK. Its first
  // normal VC of class 1 is never the one recalled, which is VC 0.
  task automatic test_shrink();
    int slot;
    int vcs  [2];
    vcs[0] = TB_LOCAL ? 0 : TB_NUM_VC + TB_NUM_RVC;
    vcs[1] = TB_LOCAL ? 1 : TB_NUM_VC;
    for (int pass = 0; pass < 2; pass++) begin
      env.reset_dut(3);
      env.write_percent = 0;
      env.queue_command(COMMAND_TAKE, TB_SLOTS - 2);
      env.queue_command(COMMAND_TAKE, TB_SLOTS - 1);
      settle(100);
      for (int occupancy = 0; occupancy <= nominal_entries(vcs[pass]); occupancy++) begin
        for (int v = 0; v < TB_NVC; v++) begin
          env.write_enable[v] = (v == vcs[pass]) && nominal_entries(v) > 0;
          env.read_enable[v]  = 1'b0;
        end
        env.read_percent  = 100;
        env.write_percent = 100;
        while (env.fifo[vcs[pass]].size() < occupancy) env.step();
        env.write_percent = 0;
        slot = env.random_used_slot(vcs[pass]);
        env.answer_enable = 1'b0;
        env.queue_command(COMMAND_TAKE, slot);
        env.run(6);
        env.read_enable[vcs[pass]] = 1'b1;
        env.read_percent = 30;
        env.write_percent = 30;
        settle(2000);
        env.answer_enable = 1'b1;
        env.queue_command(COMMAND_RETURN, slot);
        settle(2000);
        env.close_packets(200);
        env.drain(400);
        env.report($sformatf("VC %0d occupancy %0d", vcs[pass], occupancy));
      end
    end
    if (env.count_shrinks == 0 || env.count_grows == 0) env.fail("no SHRINK or GROW seen");
  endtask

  // Retire slots under traffic until no slot can be spared, then fail the port
  task automatic test_retire();
    int slot;
    int vc;
    int retired;
    retired = 0;
    env.write_percent = 70;
    env.read_percent = 60;
    while (env.count_skipped == 0 && retired < TB_SLOTS) begin
      do begin
        vc   = $urandom_range(TB_NVC - 1, 0);
        slot = env.random_used_slot(vc);
      end while (slot < 0);
      env.queue_command(COMMAND_TAKE, slot);
      env.queue_raw(1'b1, slot);
      env.queue_raw(1'b0, slot);
      settle(20000);
      if (env.count_skipped != 0) break;
      if ($urandom_range(7, 0) == 0) begin
        env.queue_command(COMMAND_RETURN, slot);
        settle(20000);
        slot = env.random_used_slot(vc);
        env.queue_command(COMMAND_TAKE, slot);
        settle(20000);
        if (env.count_skipped != 0) break;
      end
      env.queue_command(COMMAND_RETIRE, slot);
      settle(200);
      retired++;
      if (retired % 8 == 0) env.report($sformatf("%0d retired", retired));
    end
    if (env.count_skipped == 0) env.fail("no take was ever skipped");
    if (env.spare_count() != 0) env.fail("a take was skipped with a spare free");
    for (int v = 0; v < TB_NVC; v++) begin
      if (nominal_entries(v) > 0 && env.ring_size(v) != 1) begin
        env.fail($sformatf("take skipped while VC %0d keeps %0d slots", v, env.ring_size(v)));
      end
    end
    env.report("every VC down to one slot");

    // Fail the port from the test port
    env.run(50);
    if (tb_if.port_failed !== 1'b0) env.fail("port failed before it was told to");
    bist_if.fail_port = 1'b1;
    env.port_failed_expected = 1'b1;
    env.port_failed_cycle = env.cycle + 2;
    env.step();
    bist_if.fail_port = 1'b0;
    env.run(50);
    env.report("port failed");
    env.drain(20000);
  endtask

  // Compare the redirection table with the model
  // Every entry in service must map to the model's slot, that slot must be in
  // service, and no two entries may share a slot.
  function automatic void check_map(string label);
    bit seen [TB_SLOTS];
    int slot;
    for (int v = 0; v < TB_NVC; v++) begin
      for (int i = 0; i < nominal_entries(v); i++) begin
        if (dut.entry_on[v][i] !== (env.map_slot[v][i] >= 0)) begin
          env.fail($sformatf(
                   "%s: entry %0d of VC %0d in service %b, expected %b",
                   label,
                   i,
                   v,
                   dut.entry_on[v][i],
                   env.map_slot[v][i] >= 0
                   ));
          continue;
        end
        if (!dut.entry_on[v][i]) continue;
        slot = int'(dut.entry_slot[v][i]);
        if (slot != env.map_slot[v][i]) begin
          env.fail($sformatf(
                   "%s: entry %0d of VC %0d maps to slot %0d, expected %0d",
                   label,
                   i,
                   v,
                   slot,
                   env.map_slot[v][i]
                   ));
        end
        if (slot >= TB_SLOTS || env.slot_model[slot] != SLOT_USED) begin
          env.fail(
              $sformatf(
              "%s: entry %0d of VC %0d maps to slot %0d, which is not in service", label, i, v, slot
              ));
        end else if (seen[slot]) begin
          env.fail($sformatf("%s: slot %0d is mapped twice", label, slot));
        end else begin
          seen[slot] = 1'b1;
        end
      end
    end
  endfunction

  // Take a used slot of a random VC
  task automatic take_any(ref int taken[$]);
    int slot;
    do slot = env.random_used_slot($urandom_range(TB_NVC - 1, 0)); while (slot < 0);
    env.queue_command(COMMAND_TAKE, slot);
    settle(20000);
    taken.push_back(slot);
  endtask

  // Retire a spare, then take slots until no spare is left
  // Pass 0 retires the lowest spare, pass 1 the highest and pass 2 a slot that
  // became a spare again through a return.
  task automatic test_retire_spare();
    int slot;
    int spares;
    int taken  [$];
    for (int pass = 0; pass < 3; pass++) begin
      env.reset_dut(3);
      env.write_percent = 60;
      env.read_percent = 60;
      env.max_packet = 4;
      env.run(50);
      taken.delete();

      // Pick the spare to retire
      if (pass == 2) begin
        take_any(taken);
        slot = taken.pop_back();
        env.queue_command(COMMAND_RETURN, slot);
        settle(2000);
        check_map("return to spare");
        if (env.slot_model[slot] != SLOT_SPARE) env.fail("returned slot did not become a spare");
      end else begin
        slot = (pass == 0) ? env.lowest_spare() : TB_SLOTS - 1;
      end

      // Retire it and check the spare count
      spares = env.spare_count();
      env.queue_command(COMMAND_RETIRE, slot);
      settle(200);
      env.run(2);
      if (env.spare_count() != spares - 1 || int'(bist_if.spares_free) != spares - 1) begin
        env.fail($sformatf(
                 "spares_free %0d after retiring spare %0d, expected %0d",
                 bist_if.spares_free,
                 slot,
                 spares - 1
                 ));
      end
      check_map("retire");
      env.report($sformatf("pass %0d retired spare %0d", pass, slot));

      // Take slots past the last spare
      for (int k = 0; k <= spares; k++) begin
        take_any(taken);
        check_map($sformatf("take %0d", k));
      end

      // Give them back
      while (taken.size() != 0) begin
        env.queue_command(COMMAND_RETURN, taken.pop_front());
        settle(2000);
        check_map("return");
      end
      env.drain(4000);
      check_map("drain");
      if (dut.slot_state[slot] !== SLOT_RETIRED) begin
        env.fail($sformatf("retired slot %0d is in state %s", slot, dut.slot_state[slot].name()));
      end
      env.report($sformatf("pass %0d done", pass));
    end
  endtask

  // Reset in mid-traffic with commands running
  task automatic test_reset(int rounds);
    int slot;
    for (int round = 0; round < rounds; round++) begin
      env.write_percent = $urandom_range(100, 50);
      env.read_percent  = $urandom_range(80, 10);
      env.run($urandom_range(60, 5));
      slot = env.random_used_slot($urandom_range(TB_NVC - 1, 0));
      if (slot >= 0) env.queue_command(COMMAND_TAKE, slot);
      env.queue_raw(1'b1, TB_SLOTS - 1);
      env.run($urandom_range(8, 0));
      env.report($sformatf("reset %0d", round + 1));
      env.reset_dut($urandom_range(3, 1));
    end
    env.run(200);
    settle(4000);
    env.drain(2000);
  endtask

  // Break the count of one VC and expect the port to fail
  task automatic test_flag_fault();
    logic [DEPTH_W-1:0] wrong_count;
    env.run(200);
    $assertoff(0, dut.u_chk);
    wrong_count = (dut.g_vc[0].g_ring.u_vc.count_q == '0) ? DEPTH_W'(1) : '0;
    force dut.g_vc[0].g_ring.u_vc.count_q = wrong_count;
    repeat (2) @(posedge clk);
    release dut.g_vc[0].g_ring.u_vc.count_q;
    repeat (2) @(posedge clk);
    if (tb_if.port_failed !== 1'b1 || bist_if.port_failed !== 1'b1) begin
      env.fail("flag mismatch did not fail the port");
    end
    env.report("port failed on a flag mismatch");
  endtask

  // Stuck bits in one slot word
  task automatic test_ecc(int bits);
    force_bits(bits);
    for (int v = 0; v < TB_NVC; v++) begin
      env.write_enable[v] = (v <= 1);
    end
    env.max_packet = 4;
    env.write_percent = 50;
    env.read_percent = 50;
    for (int chunk = 0; chunk < 4; chunk++) begin
      env.run(1000);
      env.report($sformatf("chunk %0d", chunk + 1));
    end
    env.drain(2000);
    release_bits();
    if (bits == 2 && env.count_poisoned == 0) env.fail("no flit came out poisoned");
    if (bits == 1 && env.count_corrected == 0) env.fail("no flit came out corrected");
  endtask

  // Cancel takes that wait for an idle or blocked VC
  // Pass 0 waits on an empty VC for a credit to withhold, pass 1 has sent its
  // SHRINK and waits for an occupied entry, and pass 2 waits for a swap. The
  // sender holds its answer to the recall until the pass ends, and the pool
  // then gives the recalled credit back.
  task automatic test_cancel();
    int vc;
    int slot;
    int depth_before;
    for (int pass = 0; pass < 3; pass++) begin
      env.reset_dut(3);
      env.answer_enable = 1'b0;
      do
      vc = $urandom_range(TB_NVC - 1, 0);
      while (nominal_entries(
          vc
      ) < 2 || (!TB_LOCAL && vc == env.recall_pick()));
      for (int v = 0; v < TB_NVC; v++) begin
        env.write_enable[v] = (v == vc);
        env.read_enable[v]  = 1'b0;
      end
      env.write_percent = 0;
      if (pass != 2) begin
        env.queue_command(COMMAND_TAKE, TB_SLOTS - 2);
        env.queue_command(COMMAND_TAKE, TB_SLOTS - 1);
        settle(100);
      end

      // Fill the VC past the slot to take
      if (pass != 0) begin
        env.write_percent = 100;
        while (env.fifo[vc].size() < nominal_entries(vc)) env.step();
        env.write_percent = 0;
        env.run(2);
      end
      slot = (pass == 0) ? env.map_slot[vc][0] : env.map_slot[vc][(env.writes_per_vc[vc] - 1) %
                                                                   nominal_entries(vc)];
      depth_before = env.advertised[vc] + env.spare_count();
      env.queue_command(COMMAND_TAKE, slot);
      env.commands[0].cancel_after = 60;
      if (pass == 1) begin
        env.run(TB_LOCAL ? 1 : 4);
        env.read_enable[vc] = 1'b1;
        env.read_percent = 100;
        while (env.count_shrinks == 0) env.step();
        env.read_enable[vc] = 1'b0;
      end
      settle(200);
      if (env.count_cancelled != (pass + 1))
        env.fail($sformatf("pass %0d: take not cancelled", pass));
      // A slot lent before the cancel stays a spare, so the depth and the spares add up
      if (env.advertised[vc] + env.spare_count() != depth_before) begin
        env.fail($sformatf(
                 "pass %0d: VC %0d depth %0d and %0d spares after the cancel, %0d before",
                 pass,
                 vc,
                 env.advertised[vc],
                 env.spare_count(),
                 depth_before
                 ));
      end
      env.answer_enable   = 1'b1;
      env.read_enable[vc] = 1'b1;
      env.drain(400);
      env.run(20);
      env.report($sformatf("pass %0d: cancelled take of slot %0d on VC %0d", pass, slot, vc));
    end
    if (!TB_LOCAL && env.count_givebacks == 0) env.fail("no recalled credit was given back");
  endtask

  // Take slots by recall
  // Phase 1 takes slots on a port without traffic, each within RECALL_BOUND
  // cycles. Phase 2 recalls from a VC whose credits are all used, and the take
  // completes once a read returns one. Phase 3 runs traffic with random
  // answer delays, takes, returns and cancels, so recalls race returns,
  // SHRINKs and GROWs of their own VC.
  localparam int RECALL_BOUND = 16;

  task automatic wait_take(output int cycles);
    cycles = 0;
    while (env.busy() && cycles < 2000) begin
      env.step();
      cycles++;
    end
    if (env.busy()) env.fail("take did not finish");
  endtask

  task automatic test_recall(int rounds);
    int slot;
    int cycles;
    int worst;
    int vc;
    int other;
    int lends_before;

    // Phase 1: idle port
    env.write_percent = 0;
    env.read_percent  = 100;
    env.queue_command(COMMAND_TAKE, TB_SLOTS - 2);
    env.queue_command(COMMAND_TAKE, TB_SLOTS - 1);
    settle(100);
    worst = 0;
    for (int round = 0; round < rounds; round++) begin
      do vc = $urandom_range(TB_NVC - 1, 0); while (nominal_entries(vc) == 0);
      slot = env.random_used_slot(vc);
      env.answer_delay_max = round % 5;
      env.queue_command(COMMAND_TAKE, slot);
      wait_take(cycles);
      if (cycles > worst) worst = cycles;
      if (cycles > RECALL_BOUND) begin
        env.fail($sformatf("take of slot %0d on an idle port took %0d cycles", slot, cycles));
      end
      env.queue_command(COMMAND_RETURN, slot);
      settle(100);
      env.run(4);
    end
    if (env.count_cancelled != 0 || env.count_recall_lends != rounds) begin
      env.fail($sformatf(
               "%0d of %0d idle takes lent by recall, %0d cancelled",
               env.count_recall_lends,
               rounds,
               env.count_cancelled
               ));
    end
    env.report($sformatf("idle takes: worst %0d cycles", worst));

    // Phase 2: every credit of the recalled VC used
    vc = env.recall_pick();
    for (int v = 0; v < TB_NVC; v++) begin
      env.write_enable[v] = (v == vc);
      env.read_enable[v]  = 1'b0;
    end
    env.write_percent = 100;
    while (env.credits[vc] != 0) env.step();
    env.write_percent = 0;
    env.run(4);
    do other = $urandom_range(TB_NVC - 1, 0); while (other == vc || nominal_entries(other) == 0);
    slot = env.random_used_slot(other);
    lends_before = env.count_recall_lends;
    env.queue_command(COMMAND_TAKE, slot);
    env.run(200);
    if (!env.busy() || !env.recall_held[vc]) begin
      env.fail($sformatf("recall of VC %0d without a credit did not wait", vc));
    end
    env.read_enable[vc] = 1'b1;
    env.read_percent = 30;
    wait_take(cycles);
    if (env.count_recall_lends != lends_before + 1 || env.count_cancelled != 0) begin
      env.fail("take waiting for a used credit did not complete by recall");
    end
    env.report($sformatf(
               "recall of full VC %0d completed %0d cycles after reads resumed", vc, cycles));
    env.drain(400);
    env.queue_command(COMMAND_RETURN, slot);
    settle(100);

    // Phase 3: races under traffic
    for (int v = 0; v < TB_NVC; v++) begin
      env.write_enable[v] = (nominal_entries(v) > 0);
      env.read_enable[v]  = 1'b1;
    end
    env.write_percent = 40;
    env.read_percent = 50;
    env.answer_delay_max = 12;
    for (int round = 0; round < 4 * rounds; round++) begin
      slot = env.random_slot_in(SLOT_OUT);
      if (slot >= 0 && $urandom_range(2, 0) == 0) begin
        env.queue_command(COMMAND_RETURN, slot);
      end else begin
        do vc = $urandom_range(TB_NVC - 1, 0); while (nominal_entries(vc) == 0);
        env.queue_command(COMMAND_TAKE, env.random_used_slot(vc));
        if ($urandom_range(3, 0) == 0) env.commands[0].cancel_after = $urandom_range(12, 0);
      end
      settle(3000);
      env.run($urandom_range(10, 0));
      if (round % 40 == 39) env.report($sformatf("race round %0d", round + 1));
    end
    env.answer_enable = 1'b1;
    env.drain(2000);
    env.run(40);
    if (env.count_givebacks == 0) env.fail("no recalled credit was given back");
  endtask

  // Hold, release and rewind circuits under traffic, with peeks
  task automatic test_circuit(int rounds);
    int vc;
    int slot;
    env.max_packet = 6;
    env.write_percent = 60;
    env.read_percent = 60;
    env.peek_percent = 10;
    for (int round = 0; round < rounds; round++) begin
      do vc = $urandom_range(TB_NVC - 1, 0); while (nominal_entries(vc) == 0);

      // Hold from a head, as a circuit does
      while (!((env.fifo[vc].size() != 0 && env.fifo[vc][0].kind[0]) ||
               (env.fifo[vc].size() == 0 && env.packet_left[vc] == 0))) begin
        env.step();
      end
      env.hold[vc] = 1'b1;
      if (!env.busy()) begin
        slot = env.random_slot_in(SLOT_OUT);
        if (slot >= 0) env.queue_command(COMMAND_RETURN, slot);
        else env.queue_command(COMMAND_TAKE, env.random_used_slot(vc));
      end
      env.run($urandom_range(60, 5));
      if ($urandom_range(1, 0) == 1) begin
        env.rewind_request = vc;
        env.run($urandom_range(40, 1));
      end
      env.release_request = vc;
      env.run($urandom_range(20, 1));
      if (round % 20 == 19) begin
        env.report($sformatf(
                   "round %0d: peeks %0d releases %0d rewinds %0d",
                   round + 1,
                   env.count_peeks,
                   env.count_releases,
                   env.count_rewinds
                   ));
      end
    end
    env.peek_percent = 0;
    settle(4000);
    env.drain(4000);
    if (env.count_peeks == 0 || env.count_rewinds == 0) env.fail("no peek or rewind made");
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    full_name = {"ibuf_", TB_CONFIG, test_name};
    swap_with_write = 0;
    swap_onto_write = 0;
    insert_with_write = 0;
    env = new(in_if, out_if, ivc_if, credit_if, answer_if, bist_if, tb_if, circuit_if);
    $display("test %s: %0d VCs, %0d slots, word %0d bits", test_name, TB_NVC, TB_SLOTS, TB_WORD_W);
    env.reset_dut(4);
    unique case (test_name)
      "random": test_random(120);
      "routes": test_routes(6000);
      "swap_race": test_swap_race();
      "parked": test_parked();
      "alone": test_alone(32);
      "reset": test_reset(12);
      "flag_fault": test_flag_fault();
      "shrink": test_shrink();
      "retire": test_retire();
      "retire_spare": test_retire_spare();
      "ecc_double": test_ecc(2);
      "ecc_single": test_ecc(1);
      "circuit": test_circuit(200);
      "cancel": test_cancel();
      "recall": test_recall(40);
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    env.report("end");
    $display("inserts with a write on the VC %0d", insert_with_write);
    if (dut.u_chk.failures != 0) begin
      $fatal(1, "FAIL %s: %0d assertion failures", full_name, dut.u_chk.failures);
    end
    if (env.errors != 0) $fatal(1, "FAIL %s: %0d errors", full_name, env.errors);
    $display("PASS %s", full_name);
    $finish;
  end

endmodule
