// Allocator testbench

module tb_lnc_alloc;
  import lnc_pkg::*;
  import tb_lnc_alloc_pkg::*;

  localparam int RESET_CYCLES = 5;
  localparam int RUN_CYCLES = 20000;
  localparam int DRAIN_CYCLES = 4000;
  localparam int WATCHDOG_CYCLES = 60000;
  localparam int REPORT_CYCLES = 5000;
  localparam int PRIORITY_LENGTH = 40;
  localparam int ROUND_LENGTH = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int watchdog = 0;
  int failures = 0;
  drive_t drive;
  sample_t sample;

  lnc_ivc_if #(.NVC(NVC)) ivc[NUM_PORTS] ();
  lnc_ovc_if #(.NVC(NVC)) ovc[NUM_PORTS] ();
  lnc_probe_in_if #(.NVC(NVC)) circuit[NUM_PORTS] ();

  always #5 clk = ~clk;

  // Stop a hung run
  always @(posedge clk) begin
    watchdog++;
    if (watchdog > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog expired after %0d cycles", watchdog);
    end
  end

  lnc_alloc #(
      .NUM_VC (NUM_VC),
      .NUM_RVC(NUM_RVC)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .ivc       (ivc),
      .ovc       (ovc),
      .circuit   (circuit),
      .hold      ('0),
      .port_dead ('0),
      .probe_send('0)
  );

  // Connect the flat model signals
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign ivc[p].front_valid = drive.front_valid[p];
    assign ivc[p].front_kind = drive.front_kind[p];
    assign ivc[p].front_port = drive.front_port[p];
    assign ivc[p].front_prio = drive.front_prio[p];
    assign ivc[p].front_switch = drive.front_switch[p];
    assign ovc[p].vc_free = drive.vc_free[p];
    assign ovc[p].credit_ok = drive.credit_ok[p];
    assign ovc[p].port_ready = drive.port_ready[p];
    assign circuit[p].peek_valid = 1'b0;
    assign circuit[p].peek_vc = '0;
    assign circuit[p].bind_load = drive.bind_load[p];
    assign circuit[p].bind_port = drive.bind_port[p];
    assign circuit[p].bind_vc = drive.bind_vc[p];
    assign circuit[p].rewind = '0;
    assign circuit[p].sink_packet = '0;
    assign circuit[p].discard = '0;
    assign circuit[p].notice_valid = 1'b0;
    assign circuit[p].notice_vc = '0;
    assign circuit[p].notice_port = PORT_LOCAL;
    assign sample.read_valid[p] = ivc[p].read_valid;
    assign sample.read_vc[p] = ivc[p].read_vc;
    assign sample.va_valid[p] = ovc[p].va_valid;
    assign sample.va_vc[p] = ovc[p].va_vc;
    assign sample.st_valid[p] = ovc[p].st_valid;
    assign sample.st_in_port[p] = ovc[p].st_in_port;
    assign sample.st_vc[p] = ovc[p].st_vc;
    assign sample.st_tail[p] = ovc[p].st_tail;
  end

  // Run one cycle: check at the falling edge, drive after the rising edge
  task automatic run_cycle(alloc_env env);
    @(negedge clk);
    env.step(sample);
    @(posedge clk);
    drive <= env.current;
  endtask

  task automatic reset_dut();
    rst_n <= 1'b0;
    drive <= '0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic drain(alloc_env env);
    int cycles = 0;
    env.knobs.inject = 1'b0;
    while (!env.drained()) begin
      run_cycle(env);
      cycles++;
      if (cycles > DRAIN_CYCLES) begin
        env.fail($sformatf("drain did not finish in %0d cycles", DRAIN_CYCLES));
        break;
      end
    end
    repeat (4) run_cycle(env);
    env.check_idle();
  endtask

  // Random traffic with the given knobs
  task automatic run_random(alloc_knobs knobs, string name);
    alloc_env env = new(knobs);
    drive <= env.current;
    for (int c = 1; c <= RUN_CYCLES; c++) begin
      run_cycle(env);
      if (c % REPORT_CYCLES == 0) begin
        $display("%s: cycle %0d, %0d flits out, %0d speculative grants, %0d errors", name, c,
                 env.flits_out, env.spec_grants, env.errors);
      end
    end
    drain(env);
    $display("%s: %0d packets, %0d flits, %0d VC grants (%0d speculative), longest wait %0d", name,
             env.next_packet, env.flits_out, env.va_grants, env.spec_grants, env.max_wait);
    $display("%s: %0d normal VCs reused before their credits were back, %0d recovery binds", name,
             env.normal_reuse, env.recovery_reuse);
    if (env.spec_grants == 0) env.fail("no speculative grant was seen");
    if (env.normal_reuse == 0) env.fail("no normal VC was reused early");
    if (env.recovery_reuse == 0) env.fail("no recovery VC was bound");
    if (env.switch_blocked == 0) env.fail("no switching head was held");
    if (knobs.check_groups) begin
      $display("%s: %0d VC grants beside a group of another class", name, env.group_contests);
      if (env.group_contests == 0) env.fail("no group met another of a different class");
    end
    failures += env.errors;
  endtask

  // Four ports of distinct classes compete for the local output
  task automatic run_priority();
    alloc_knobs knobs = new();
    alloc_env env;
    int expected[$] = '{4, 3, 2, 1};
    knobs.inject = 1'b0;
    knobs.ready_percent = 100;
    knobs.credit_delay_min = 1;
    knobs.credit_delay_max = 1;
    knobs.switch_percent = 0;
    knobs.age_limit = WATCHDOG_CYCLES;
    env = new(knobs);
    env.add_packet(1, normal_vc(1'b0, 0, NUM_VC, NUM_RVC), PRIORITY_LENGTH, PORT_LOCAL, 0);
    env.add_packet(2, normal_vc(1'b0, 0, NUM_VC, NUM_RVC), PRIORITY_LENGTH, PORT_LOCAL, 1);
    env.add_packet(3, normal_vc(1'b1, 0, NUM_VC, NUM_RVC), PRIORITY_LENGTH, PORT_LOCAL, 2);
    env.add_packet(4, normal_vc(1'b1, 0, NUM_VC, NUM_RVC), PRIORITY_LENGTH, PORT_LOCAL, 3);
    env.current = env.next_drive();
    drive <= env.current;
    drain(env);
    $display("priority: tails left in port order %p", env.tail_order);
    if (env.tail_order != expected) begin
      env.fail($sformatf("tails left in order %p, expected %p", env.tail_order, expected));
    end
    failures += env.errors;
  endtask

  // Heads of several groups ask for one output in the same cycle
  task automatic run_group_round(port_e out_port, contender_t heads[$], int expected);
    alloc_knobs knobs = new();
    alloc_env   env;
    knobs.inject = 1'b0;
    knobs.ready_percent = 100;
    knobs.credit_delay_min = 1;
    knobs.credit_delay_max = 1;
    knobs.switch_percent = 0;
    knobs.age_limit = WATCHDOG_CYCLES;
    knobs.check_groups = 1'b1;
    env = new(knobs);
    foreach (heads[k]) begin
      env.add_packet(heads[k].in_port, group_vc(heads[k].group), ROUND_LENGTH, out_port,
                     heads[k].prio);
    end
    env.current = env.next_drive();
    drive <= env.current;
    drain(env);
    $display("group_priority: output %0d, %0d heads, first VC to group %0d, expected group %0d",
             out_port, heads.size(), env.first_group[out_port], expected);
    if (env.first_group[out_port] != expected) begin
      env.fail($sformatf(
               "output %0d gave its first VC to group %0d, expected group %0d",
               out_port,
               env.first_group[out_port],
               expected
               ));
    end
    failures += env.errors;
  endtask

  // Group rounds in both orders of class, then random traffic
  task automatic run_group_priority();
    alloc_knobs knobs = new();
    run_group_round(PORT_LOCAL, '{'{PORT_NORTH, 0, 3}, '{PORT_EAST, 2, 0}}, 0);
    run_group_round(PORT_LOCAL, '{'{PORT_NORTH, 0, 0}, '{PORT_EAST, 2, 3}}, 2);
    run_group_round(PORT_WEST, '{'{PORT_NORTH, 0, 1}, '{PORT_SOUTH, 2, 2}}, 2);
    run_group_round(PORT_WEST, '{'{PORT_NORTH, 0, 2}, '{PORT_SOUTH, 2, 1}}, 0);
    // Recovery heads are bound, so the normal group of the top class wins.
    run_group_round(
        PORT_LOCAL,
        '{'{PORT_NORTH, 0, 1}, '{PORT_EAST, 1, 0}, '{PORT_SOUTH, 2, 2}, '{PORT_WEST, 3, 3}}, 2);
    run_group_round(
        PORT_LOCAL,
        '{'{PORT_NORTH, 0, 3}, '{PORT_EAST, 1, 2}, '{PORT_SOUTH, 2, 1}, '{PORT_WEST, 3, 0}}, 0);
    run_group_round(PORT_EAST, '{'{PORT_LOCAL, 0, 2}, '{PORT_NORTH, 0, 0}, '{PORT_SOUTH, 2, 1}}, 0);
    run_group_round(PORT_NORTH, '{'{PORT_LOCAL, 2, 1}, '{PORT_EAST, 2, 0}, '{PORT_WEST, 1, 0}}, 2);
    knobs.check_groups = 1'b1;
    run_random(knobs, "group_priority");
  endtask

  initial begin
    alloc_knobs knobs = new();
    string test;
    if (!$value$plusargs("test=%s", test)) test = "random";
    $display("tb_lnc_alloc: test %s", test);
    reset_dut();
    case (test)
      "random": begin
        run_random(knobs, "random");
      end
      "saturate": begin
        knobs.inject_percent = 100;
        knobs.ready_percent = 75;
        knobs.credit_delay_min = 4;
        knobs.credit_delay_max = 20;
        // Six of ten VCs are recovery VCs, which are bound again only after all
        // credits return, so heads queue for them well beyond the random test.
        knobs.starve_bound = 2 * STARVE_BOUND;
        run_random(knobs, "saturate");
      end
      "fair": begin
        knobs.inject_percent = 100;
        knobs.random_prio = 1'b0;
        knobs.ready_percent = 100;
        knobs.switch_percent = 1;
        run_random(knobs, "fair");
      end
      "priority": begin
        run_priority();
      end
      "group_priority": begin
        run_group_priority();
      end
      default: $fatal(1, "unknown test %s", test);
    endcase
    if (failures != 0) $fatal(1, "FAIL alloc_%s with %0d errors", test, failures);
    $display("PASS alloc_%s", test);
    $finish;
  end

endmodule
