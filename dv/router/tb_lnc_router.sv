// Single router testbench

module tb_lnc_router;
  import lnc_pkg::*;
  import tb_lnc_router_pkg::*;

  localparam int unsigned LINK_W = link_word_w(FLIT_W);
  localparam int RESET_CYCLES = 8;
  localparam int SETTLE_CYCLES = 40;
  localparam int RUN_CYCLES = 20000;
  localparam int DRAIN_CYCLES = 4000;
  localparam int WATCHDOG_CYCLES = 80000;
  localparam int SWEEP_WATCHDOG_CYCLES = 400000;
  localparam int REPORT_CYCLES = 5000;
  localparam int HOP_CYCLES = 4;
  localparam int ROUTER_CYCLES = 3;
  localparam int LATENCY_GAP = 20;
  localparam int AGE_FILL_CYCLES = 30;
  localparam int AGE_STALL_CYCLES = 200;
  localparam int AGE_RACE_MIN = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int cycle = 0;
  int failures = 0;
  int watchdog_cycles = WATCHDOG_CYCLES;
  mesh_cfg_t router_cfg = MESH_CFG_RESET;

  // Router ports
  router_events_t events;
  logic [3:0] link_dead;
  logic [3:0] link_rx_valid;
  logic [3:0][LINK_W-1:0] link_rx_word;
  logic [3:0] link_tx_valid;
  logic [3:0][LINK_W-1:0] link_tx_word;
  fault_map_t fault_map;
  logic router_dead;
  logic [3:0][3:0] fuse_neighbor_links = '0;
  logic [3:0] soft_link_dead = '0;
  logic [NUM_PORTS-1:0][2:0] slot_spares_free;
  logic [NUM_PORTS-1:0][7:0] slot_retired;
  logic [NUM_PORTS-1:0] slot_port_failed;
  logic [NUM_PORTS-1:0][NVC-1:0][DEPTH_W-1:0] vc_depths;
  router_events_t allowed_events = '0;
  bit links_may_die = 1'b0;

  lnc_flit_if #(.FLIT_W(FLIT_W)) inject ();
  lnc_credit_if inject_credit ();
  lnc_flit_if #(.FLIT_W(FLIT_W)) eject ();
  lnc_credit_if eject_credit ();

  // Neighbor link ends
  lnc_flit_if #(.FLIT_W(FLIT_W)) neighbor_tx_flit[NUM_MESH_PORTS] ();
  lnc_credit_if neighbor_tx_credit[NUM_MESH_PORTS] ();
  lnc_credit_if neighbor_tx_answer[NUM_MESH_PORTS] ();
  lnc_circ_if neighbor_tx_circ[NUM_MESH_PORTS] ();
  lnc_flit_if #(.FLIT_W(FLIT_W)) neighbor_rx_flit[NUM_MESH_PORTS] ();
  lnc_credit_if neighbor_rx_credit[NUM_MESH_PORTS] ();
  lnc_circ_if neighbor_rx_circ[NUM_MESH_PORTS] ();
  lnc_link_ctl_if neighbor_ctl[NUM_MESH_PORTS] ();

  // Flat testbench view
  flits_t drive_flits;
  credits_t drive_credits;
  credits_t drive_answers;
  flits_t out_flits;
  credits_t in_credits;
  bit [NUM_PORTS-1:0] link_ready;

  always #5 clk = ~clk;

  // Count cycles and stop a hung run
  always @(posedge clk) begin
    cycle++;
    if (cycle > watchdog_cycles) begin
      $fatal(1, "watchdog expired after %0d cycles", cycle);
    end
  end

  lnc_router #(
      .FLIT_W   (FLIT_W),
      .NUM_VC   (NUM_VC),
      .NUM_RVC  (NUM_RVC),
      .VC_DEPTH (VC_DEPTH),
      .RVC_DEPTH(RVC_DEPTH)
  ) dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .tile                   (TILE),
      .cfg                    (router_cfg),
      .fuse_tile_dead         (1'b0),
      .fuse_link_dead         (4'b0),
      .fuse_neighbor_dead     (4'b0),
      .fuse_neighbor_link_dead(fuse_neighbor_links),
      .soft_link_dead         (soft_link_dead),
      .fault_map              (fault_map),
      .router_dead            (router_dead),
      .events                 (events),
      .link_dead              (link_dead),
      .slot_spares_free       (slot_spares_free),
      .slot_retired           (slot_retired),
      .slot_port_failed       (slot_port_failed),
      .vc_depths              (vc_depths),
      .link_rx_valid          (link_rx_valid),
      .link_rx_word           (link_rx_word),
      .link_tx_valid          (link_tx_valid),
      .link_tx_word           (link_tx_word),
      .inject                 (inject),
      .inject_credit          (inject_credit),
      .eject                  (eject),
      .eject_credit           (eject_credit)
  );

  // Local port
  assign inject.valid = drive_flits.valid[PORT_LOCAL];
  assign inject.sb = drive_flits.sb[PORT_LOCAL];
  assign inject.data = drive_flits.data[PORT_LOCAL];
  assign eject_credit.msg = drive_credits[PORT_LOCAL];
  assign out_flits.valid[PORT_LOCAL] = eject.valid;
  assign out_flits.sb[PORT_LOCAL] = eject.sb;
  assign out_flits.data[PORT_LOCAL] = eject.data;
  assign in_credits[PORT_LOCAL] = inject_credit.msg;
  assign link_ready[PORT_LOCAL] = 1'b1;

  // Neighbor routers' link layers
  for (genvar m = 0; m < NUM_MESH_PORTS; m++) begin : g_neighbor
    localparam int P = m + 1;

    assign neighbor_tx_flit[m].valid = drive_flits.valid[P];
    assign neighbor_tx_flit[m].sb = drive_flits.sb[P];
    assign neighbor_tx_flit[m].data = drive_flits.data[P];
    assign neighbor_tx_credit[m].msg = drive_credits[P];
    assign neighbor_tx_answer[m].msg = drive_answers[P];
    assign neighbor_tx_circ[m].msg = '{op: CIRC_NONE, default: '0};
    assign neighbor_rx_circ[m].ready = 1'b1;
    assign neighbor_ctl[m].force_dead = 1'b0;
    assign out_flits.valid[P] = neighbor_rx_flit[m].valid;
    assign out_flits.sb[P] = neighbor_rx_flit[m].sb;
    assign out_flits.data[P] = neighbor_rx_flit[m].data;
    assign in_credits[P] = neighbor_rx_credit[m].msg;
    assign link_ready[P] = neighbor_ctl[m].tx_ready;

    lnc_link #(
        .FLIT_W(FLIT_W),
        .NVC   (NVC)
    ) u_neighbor (
        .clk      (clk),
        .rst_n    (rst_n),
        .cfg      (MESH_CFG_RESET),
        .tx_valid (link_rx_valid[m]),
        .tx_word  (link_rx_word[m]),
        .rx_valid (link_tx_valid[m]),
        .rx_word  (link_tx_word[m]),
        .tx_flit  (neighbor_tx_flit[m]),
        .tx_credit(neighbor_tx_credit[m]),
        .tx_answer(neighbor_tx_answer[m]),
        .tx_circ  (neighbor_tx_circ[m]),
        .rx_flit  (neighbor_rx_flit[m]),
        .rx_credit(neighbor_rx_credit[m]),
        .rx_circ  (neighbor_rx_circ[m]),
        .ctl      (neighbor_ctl[m])
    );
  end

  // Check every link event stays quiet
  always @(posedge clk) begin
    if (rst_n && cycle > RESET_CYCLES + SETTLE_CYCLES) begin
      if ((events & ~allowed_events) != '0) begin
        failures++;
        $error("unexpected router event %h", events);
      end
      if (link_dead != '0 && !links_may_die) begin
        failures++;
        $error("link died: %b", link_dead);
      end
    end
  end

  // Run one cycle: check at the falling edge, drive after the rising edge
  task automatic run_cycle(router_env env);
    @(negedge clk);
    env.step(out_flits, in_credits, link_ready);
    @(posedge clk);
    drive_flits   <= env.drive_flits;
    drive_credits <= env.drive_credits;
    drive_answers <= env.drive_answers;
  endtask

  task automatic reset_dut();
    rst_n <= 1'b0;
    drive_flits <= '0;
    drive_credits <= '0;
    drive_answers <= '0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    repeat (SETTLE_CYCLES) @(posedge clk);
  endtask

  task automatic drain(router_env env);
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
    repeat (20) run_cycle(env);
    env.check_idle();
  endtask

  task automatic report(router_env env, string name);
    $display("%s: %0d packets sent, %0d received, %0d flits, %0d back-to-back heads on one VC",
             name, env.packets_sent, env.packets_received, env.flits_received, env.b2b_heads);
    if (env.packets_received != 0) begin
      $display("%s: mean packet latency %0d cycles, longest %0d", name,
               env.latency_sum / env.packets_received, env.latency_max);
    end
    failures += env.errors;
  endtask

  // Random traffic on all five ports
  task automatic run_random(router_knobs knobs, string name);
    router_env env = new(knobs);
    for (int c = 1; c <= RUN_CYCLES; c++) begin
      run_cycle(env);
      if (c % REPORT_CYCLES == 0) begin
        $display("%s: cycle %0d, %0d packets received, %0d errors", name, c, env.packets_received,
                 env.errors);
      end
    end
    drain(env);
    report(env, name);
    if (env.b2b_heads == 0) env.fail("no back-to-back packets on one VC");
  endtask

  // Find the cycle a flit with this id crosses a link word or the local port
  function automatic bit word_has(logic valid, logic [LINK_W-1:0] word, int id);
    link_ctl_t ctl;
    logic [FLIT_W-1:0] payload;
    ctl = link_ctl_t'(word[LINK_W-1-:LINK_CTL_W]);
    payload = word[CRC_W+:FLIT_W];
    return valid && ctl.has_flit && payload[ID_LSB+:ID_W] == ID_W'(id);
  endfunction

  function automatic bit port_in_has(int port, int id);
    if (port == int'(PORT_LOCAL)) return inject.valid && inject.data[ID_LSB+:ID_W] == ID_W'(id);
    return word_has(link_rx_valid[port-1], link_rx_word[port-1], id);
  endfunction

  function automatic bit port_out_has(int port, int id);
    if (port == int'(PORT_LOCAL)) return eject.valid && eject.data[ID_LSB+:ID_W] == ID_W'(id);
    return word_has(link_tx_valid[port-1], link_tx_word[port-1], id);
  endfunction

  // Time one packet through the idle router
  task automatic time_one(router_env env, int in_port, coord_t dst, int length, int expected);
    router_packet packet;
    int start = -1;
    int finish = -1;
    packet = env.add_packet(in_port, normal_vc(1'b0, 0, NUM_VC, NUM_RVC), length, dst);
    for (int c = 0; c < LATENCY_GAP; c++) begin
      @(negedge clk);
      if (start < 0 && port_in_has(in_port, packet.id)) start = cycle;
      if (finish < 0 && port_out_has(packet.out_port, packet.id)) finish = cycle;
      env.step(out_flits, in_credits, link_ready);
      @(posedge clk);
      drive_flits   <= env.drive_flits;
      drive_credits <= env.drive_credits;
    end
    $display("latency: head from port %0d to port %0d took %0d cycles (expected %0d)", in_port,
             packet.out_port, finish - start, expected);
    if (start < 0 || finish < 0 || finish - start != expected) begin
      env.fail($sformatf(
               "head from port %0d to %0d took %0d cycles, expected %0d",
               in_port,
               packet.out_port,
               finish - start,
               expected
               ));
    end
  endtask

  // Zero-load latency of every kind of hop
  task automatic run_latency();
    router_knobs knobs = new();
    router_env   env;
    knobs.inject = 1'b0;
    env = new(knobs);
    time_one(env, PORT_WEST, '{x: 4'd3, y: 4'd1}, 1, HOP_CYCLES);
    time_one(env, PORT_WEST, '{x: 4'd3, y: 4'd1}, 4, HOP_CYCLES);
    time_one(env, PORT_NORTH, '{x: 4'd1, y: 4'd3}, 1, HOP_CYCLES);
    time_one(env, PORT_EAST, '{x: 4'd1, y: 4'd0}, 3, HOP_CYCLES);
    time_one(env, PORT_LOCAL, '{x: 4'd0, y: 4'd1}, 1, ROUTER_CYCLES);
    time_one(env, PORT_SOUTH, '{x: 4'd1, y: 4'd1}, 2, HOP_CYCLES);
    drain(env);
    report(env, "latency");
  endtask

  // Age a waiting packet, then let it overtake at the next router
  // A west packet waits at the east output, whose credits the packets ahead
  // of it have used up and the stalled neighbor does not return. Its head must
  // leave with the age steps it gained. That head then arrives again from
  // the west beside a fresh north packet, both for the local port, after a
  // reset. With equal ages the north packet leaves first, because every
  // round-robin pointer starts at the lowest port, and with the gained age
  // the west packet must leave first.
  task automatic run_age();
    router_knobs knobs = new();
    router_env env;
    router_packet waiting;
    router_packet fresh;
    router_packet racer;
    head_t aged;
    coord_t east_dst = '{x: 4'd3, y: 4'd1};
    bit north_first[2];

    knobs.inject = 1'b0;
    knobs.stall[PORT_EAST] = 1'b1;
    env = new(knobs);
    for (int k = 0; k < NUM_VC; k++) begin
      void'(env.add_packet(PORT_LOCAL, normal_vc(1'b0, k, NUM_VC, NUM_RVC), VC_DEPTH, east_dst,
                           1'b0, 0, 0));
    end
    repeat (AGE_FILL_CYCLES) run_cycle(env);
    waiting =
        env.add_packet(PORT_WEST, normal_vc(1'b0, 0, NUM_VC, NUM_RVC), 1, east_dst, 1'b0, 0, 0);
    $display("age: east output stalled for %0d cycles", AGE_STALL_CYCLES);
    repeat (AGE_STALL_CYCLES) run_cycle(env);
    knobs.stall[PORT_EAST] = 1'b0;
    drain(env);
    report(env, "age");
    aged = waiting.got_head;
    $display("age: waiting head left after %0d cycles with age %0d",
             waiting.finish_cycle - waiting.start_cycle, aged.age);
    if (aged.age < AGE_W'(AGE_RACE_MIN)) begin
      failures++;
      $error("waiting head left with age %0d, expected at least %0d", aged.age, AGE_RACE_MIN);
    end

    for (int run = 0; run < 2; run++) begin
      reset_dut();
      knobs = new();
      knobs.inject = 1'b0;
      env = new(knobs);
      fresh = env.add_packet(PORT_NORTH, normal_vc(1'b0, 0, NUM_VC, NUM_RVC), 1, TILE, 1'b0, 0, 0);
      racer = env.add_packet(
          PORT_WEST,
          normal_vc(
              1'b0, 0, NUM_VC, NUM_RVC
          ),
          1,
          TILE,
          1'b0,
          0,
          (run == 0) ? 0 : int'(aged.age)
      );
      drain(env);
      report(env, "age");
      north_first[run] = fresh.finish_cycle < racer.finish_cycle;
      $display("age: west head of age %0d left at %0d, north head of age 0 at %0d", racer.head.age,
               racer.finish_cycle, fresh.finish_cycle);
    end
    if (!north_first[0]) begin
      failures++;
      $error("with equal ages the west head left before the north head");
    end
    if (north_first[1]) begin
      failures++;
      $error("the aged west head did not overtake the north head");
    end
  endtask

  // Mark heads toward dead links and hold heads whose port died here
  // The neighbor link fuses are set before reset. The east link is then
  // killed through soft_link_dead, and heads toward it must show switch_front
  // while the idle probe model leaves them at the front.
  task automatic run_fault(router_knobs knobs);
    router_env env = new(knobs);
    router_packet stuck[$];
    int switching;
    env.faults.neighbor_dead = fuse_neighbor_links;
    for (int c = 1; c <= RUN_CYCLES / 4; c++) run_cycle(env);
    drain(env);

    // Kill the east link here and send heads into it
    allowed_events.link_died = '1;
    links_may_die = 1'b1;
    soft_link_dead[mesh_index(PORT_EAST)] <= 1'b1;
    env.faults.own_dead[mesh_index(PORT_EAST)] = 1'b1;
    repeat (LATENCY_GAP) run_cycle(env);
    if (!fault_map.own_dead[mesh_index(PORT_EAST)])
      env.fail("east link missing from the fault map");
    stuck.push_back(env.add_packet(
                    PORT_WEST, normal_vc(1'b0, 1, NUM_VC, NUM_RVC), 3, '{x: 4'd3, y: 4'd2}));
    stuck.push_back(env.add_packet(
                    PORT_LOCAL, normal_vc(1'b1, 0, NUM_VC, NUM_RVC), 1, '{x: 4'd2, y: 4'd0}));
    stuck.push_back(env.add_packet(
                    PORT_WEST, normal_vc(1'b1, 1, NUM_VC, NUM_RVC), 2, '{x: 4'd1, y: 4'd0}, 1'b1
                    ));
    void'(env.add_packet(PORT_WEST, normal_vc(1'b0, 0, NUM_VC, NUM_RVC), 2, '{x: 4'd1, y: 4'd3}));
    void'(env.add_packet(
        PORT_LOCAL, normal_vc(1'b0, 0, NUM_VC, NUM_RVC), 1, '{x: 4'd1, y: 4'd0}
    ));
    repeat (LATENCY_GAP * 10) run_cycle(env);
    if (env.held.size() != stuck.size()) env.fail("a head toward a dead port was not held");
    if (env.by_id.size() != 0) env.fail("traffic beside the held heads did not arrive");
    switching = 0;
    foreach (stuck[k]) begin
      if (switch_front_of(stuck[k].in_port, stuck[k].in_vc)) switching++;
    end
    if (switching != stuck.size()) begin
      env.fail($sformatf("%0d of %0d held heads show switch_front", switching, stuck.size()));
    end
    $display("fault: %0d heads held at the dead port with switch_front, other traffic delivered",
             env.held.size());
    report(env, "fault");
  endtask

  // ---------------------------------------------------------------- circuit tests
  // The probe model passes the script's controls from tb_circuit_pkg to the
  // router, and the environment captures output flits instead of scoring them.

  bit env_running = 1'b0;
  int circuit_errors = 0;

  function automatic bit switch_front_of(int port, int vc);
    case (port)
      0: return dut.pin[0].switch_front[vc];
      1: return dut.pin[1].switch_front[vc];
      2: return dut.pin[2].switch_front[vc];
      3: return dut.pin[3].switch_front[vc];
      default: return dut.pin[4].switch_front[vc];
    endcase
  endfunction

  function automatic bit held_none_of(int port, int vc);
    case (port)
      0: return dut.pin[0].held_none[vc];
      1: return dut.pin[1].held_none[vc];
      2: return dut.pin[2].held_none[vc];
      3: return dut.pin[3].held_none[vc];
      default: return dut.pin[4].held_none[vc];
    endcase
  endfunction

  function automatic bit front_valid_of(int port, int vc);
    case (port)
      0: return dut.ivc[0].front_valid[vc];
      1: return dut.ivc[1].front_valid[vc];
      2: return dut.ivc[2].front_valid[vc];
      3: return dut.ivc[3].front_valid[vc];
      default: return dut.ivc[4].front_valid[vc];
    endcase
  endfunction

  function automatic bit credit_full_of(int port, int vc);
    case (port)
      0: return dut.pout[0].credit_full[vc];
      1: return dut.pout[1].credit_full[vc];
      2: return dut.pout[2].credit_full[vc];
      3: return dut.pout[3].credit_full[vc];
      default: return dut.pout[4].credit_full[vc];
    endcase
  endfunction

  function automatic bit vc_free_of(int port, int vc);
    case (port)
      0: return dut.ovc[0].vc_free[vc];
      1: return dut.ovc[1].vc_free[vc];
      2: return dut.ovc[2].vc_free[vc];
      3: return dut.ovc[3].vc_free[vc];
      default: return dut.ovc[4].vc_free[vc];
    endcase
  endfunction

  function automatic void check(bit ok, string text);
    if (!ok) begin
      circuit_errors++;
      $error("cycle %0d: %s", cycle, text);
    end
  endfunction

  // Run the environment beside the script
  task automatic start_env(router_env env);
    env_running = 1'b1;
    fork
      while (env_running) run_cycle(env);
    join_none
    @(posedge clk);
  endtask

  task automatic stop_env();
    env_running = 1'b0;
    repeat (3) @(posedge clk);
  endtask

  function automatic router_env circuit_env();
    router_knobs knobs = new();
    router_env   env;
    knobs.inject = 1'b0;
    knobs.capture = 1'b1;
    env = new(knobs);
    return env;
  endfunction

  // Wait for the switching head of one VC
  task automatic wait_switch(int port, int vc, string what);
    int waited = 0;
    while (!switch_front_of(
        port, vc
    ) && waited < 60) begin
      @(posedge clk);
      waited++;
    end
    check(switch_front_of(port, vc), $sformatf(
          "%s: no switch_front on port %0d VC %0d", what, port, vc));
  endtask

  task automatic pulse_bind(int port, int vc, port_e out_port, int out_vc);
    tb_circuit_pkg::bind_port[port][vc] <= out_port;
    tb_circuit_pkg::bind_vc[port][vc]   <= VC_W'(out_vc);
    tb_circuit_pkg::bind_load[port][vc] <= 1'b1;
    @(posedge clk);
    tb_circuit_pkg::bind_load[port][vc] <= 1'b0;
  endtask

  // Count the captured flits of one packet at one port and VC (any VC if negative)
  function automatic int flits_of(router_env env, router_packet packet, int port, int vc);
    int count = 0;
    int index = 0;
    foreach (env.captured[k]) begin
      if (env.captured[k].port != port || (vc >= 0 && int'(env.captured[k].sb.vc) != vc)) continue;
      if (env.captured[k].data[ID_LSB+:ID_W] != ID_W'(packet.id)) continue;
      if (env.captured[k].data[INDEX_LSB+:INDEX_W] != INDEX_W'(index)) continue;
      if (env.captured[k].sb.kind[1] != (index == packet.length - 1)) continue;
      if (env.captured[k].sb.poison) continue;
      count++;
      index++;
    end
    return count;
  endfunction

  function automatic int flits_at(router_env env, int port);
    int count = 0;
    foreach (env.captured[k]) if (env.captured[k].port == port) count++;
    return count;
  endfunction

  task automatic expect_credits(router_env env, int port, int vc, string what);
    int waited = 0;
    while (env.credits[port][vc] != env.depth[port][vc] && waited < 100) begin
      @(posedge clk);
      waited++;
    end
    check(env.credits[port][vc] == env.depth[port][vc], $sformatf(
          "%s: port %0d VC %0d holds %0d of %0d credits",
          what,
          port,
          vc,
          env.credits[port][vc],
          env.depth[port][vc]
          ));
  endtask

  // Peek at a switching head of the west port and check the tapped head
  task automatic peek_west(int vc, head_t expected);
    int waited = 0;
    bit granted = 1'b0;
    bit seen = 1'b0;
    tb_circuit_pkg::peek_vc[PORT_WEST] <= VC_W'(vc);
    tb_circuit_pkg::peek_valid[PORT_WEST] <= 1'b1;
    while (!granted && waited < 10) begin
      @(negedge clk);
      granted = dut.pin[4].peek_grant;
      @(posedge clk);
      waited++;
    end
    tb_circuit_pkg::peek_valid[PORT_WEST] <= 1'b0;
    check(granted, "peek never granted");
    @(negedge clk);
    seen = dut.pin[4].peek_head_valid;
    check(seen && dut.pin[4].peek_head == expected && !dut.pin[4].peek_poison,
          "peek_head differs from the stored head or came late");
    @(posedge clk);
    @(negedge clk);
    check(!dut.pin[4].peek_head_valid, "peek_head_valid longer than one cycle");
    @(posedge clk);
  endtask

  // Bind a switching normal VC and two recovery VCs
  task automatic run_circuit_bind();
    router_env env = circuit_env();
    router_packet packet;
    int vc = normal_vc(1'b0, 0, NUM_VC, NUM_RVC);
    int rvc_out = recovery_vc(1'b0, 0, NUM_VC, NUM_RVC);
    int rvc_in = recovery_vc(1'b1, 1, NUM_VC, NUM_RVC);
    start_env(env);

    $display("circuit_bind: peek and bind a normal VC at the switch router");
    packet = env.add_packet(PORT_WEST, vc, 3, '{x: 4'd3, y: 4'd1}, 1'b1);
    wait_switch(PORT_WEST, vc, "bind");
    repeat (10) @(posedge clk);
    check(env.captured.size() == 0, "a switching head left before its bind");
    peek_west(vc, packet.expected[0][HEAD_W-1:0]);
    repeat (5) @(posedge clk);
    check(switch_front_of(PORT_WEST, vc), "peek popped the switching head");
    pulse_bind(PORT_WEST, vc, PORT_NORTH, rvc_out);
    repeat (2) @(posedge clk);
    check(!switch_front_of(PORT_WEST, vc), "switch_front stayed high after the bind");
    repeat (30) @(posedge clk);
    check(flits_of(env, packet, PORT_NORTH, rvc_out) == 3, "bound packet did not leave whole");
    expect_credits(env, PORT_WEST, vc, "bind");
    repeat (20) @(posedge clk);
    check(credit_full_of(PORT_NORTH, rvc_out), "credit_full did not return");

    $display("circuit_bind: recovery VC bound while empty");
    pulse_bind(PORT_WEST, rvc_in, PORT_SOUTH, recovery_vc(1'b1, 2, NUM_VC, NUM_RVC));
    packet = env.add_packet(PORT_WEST, rvc_in, 2, '{x: 4'd1, y: 4'd3});
    repeat (30) @(posedge clk);
    check(flits_of(env, packet, PORT_SOUTH, recovery_vc(1'b1, 2, NUM_VC, NUM_RVC)) == 2,
          "packet on a recovery VC bound in advance did not leave");

    $display("circuit_bind: recovery head waits for its bind");
    rvc_in = recovery_vc(1'b0, 1, NUM_VC, NUM_RVC);
    packet = env.add_packet(PORT_WEST, rvc_in, 2, '{x: 4'd3, y: 4'd1});
    repeat (30) @(posedge clk);
    check(flits_at(env, PORT_EAST) == 0, "recovery head was VC-allocated");
    pulse_bind(PORT_WEST, rvc_in, PORT_EAST, recovery_vc(1'b0, 1, NUM_VC, NUM_RVC));
    repeat (30) @(posedge clk);
    check(flits_of(env, packet, PORT_EAST, recovery_vc(1'b0, 1, NUM_VC, NUM_RVC)) == 2,
          "recovery packet did not leave after its bind");
    expect_credits(env, PORT_WEST, rvc_in, "recovery bind");
    stop_env();
  endtask

  // Hold a bound packet, then release it or rewind it
  task automatic run_circuit_hold(bit do_rewind);
    router_env env = circuit_env();
    router_packet packet;
    int vc = normal_vc(1'b0, 1, NUM_VC, NUM_RVC);
    int rvc = recovery_vc(1'b0, 2, NUM_VC, NUM_RVC);
    string name = do_rewind ? "circuit_rewind" : "circuit_hold";
    start_env(env);

    packet = env.add_packet(PORT_WEST, vc, 3, '{x: 4'd3, y: 4'd1}, 1'b1);
    wait_switch(PORT_WEST, vc, name);
    tb_circuit_pkg::hold[PORT_WEST][vc] <= 1'b1;
    pulse_bind(PORT_WEST, vc, PORT_NORTH, rvc);
    repeat (30) @(posedge clk);
    check(flits_of(env, packet, PORT_NORTH, rvc) == 3, $sformatf(
          "%s: held packet did not leave", name));
    check(env.credits[PORT_WEST][vc] == env.depth[PORT_WEST][vc] - 3, $sformatf(
          "%s: %0d credits returned while held",
          name,
          env.credits[PORT_WEST][vc] - (env.depth[PORT_WEST][vc] - 3)
          ));
    check(!front_valid_of(PORT_WEST, vc), $sformatf("%s: front shown after the held tail", name));
    check(!held_none_of(PORT_WEST, vc), $sformatf("%s: held_none high with held slots", name));

    if (do_rewind) begin
      $display("%s: rewind to the head and send it again on another port", name);
      tb_circuit_pkg::rewind[PORT_WEST][vc] <= 1'b1;
      @(posedge clk);
      tb_circuit_pkg::rewind[PORT_WEST][vc] <= 1'b0;
      wait_switch(PORT_WEST, vc, name);
      repeat (5) @(posedge clk);
      check(flits_of(env, packet, PORT_EAST, rvc) == 0, "rewound head left before its bind");
      pulse_bind(PORT_WEST, vc, PORT_EAST, rvc);
      repeat (30) @(posedge clk);
      check(flits_of(env, packet, PORT_EAST, rvc) == 3, "rewound packet did not leave again");
    end

    $display("%s: release the held slots", name);
    tb_circuit_pkg::release_held[PORT_WEST][vc] <= 1'b1;
    tb_circuit_pkg::hold[PORT_WEST][vc] <= 1'b0;
    @(posedge clk);
    tb_circuit_pkg::release_held[PORT_WEST][vc] <= 1'b0;
    expect_credits(env, PORT_WEST, vc, name);
    check(held_none_of(PORT_WEST, vc), $sformatf("%s: held_none low after the release", name));
    stop_env();
  endtask

  // Sink one switching packet and discard a recovery VC
  task automatic run_circuit_sink();
    router_env env = circuit_env();
    router_packet packet;
    int vc = normal_vc(1'b1, 0, NUM_VC, NUM_RVC);
    int rvc = recovery_vc(1'b0, 0, NUM_VC, NUM_RVC);
    start_env(env);

    $display("circuit_sink: sink a four-flit packet");
    packet = env.add_packet(PORT_WEST, vc, 4, '{x: 4'd3, y: 4'd1}, 1'b1);
    wait_switch(PORT_WEST, vc, "sink");
    tb_circuit_pkg::sink_packet[PORT_WEST][vc] <= 1'b1;
    @(posedge clk);
    tb_circuit_pkg::sink_packet[PORT_WEST][vc] <= 1'b0;
    expect_credits(env, PORT_WEST, vc, "sink");
    packet = env.add_packet(PORT_WEST, vc, 2, '{x: 4'd1, y: 4'd1});
    repeat (30) @(posedge clk);
    check(env.captured.size() == 2 && flits_of(env, packet, PORT_LOCAL, -1) == 2,
          "sunk packet left, or the VC did not serve the next one");

    $display("circuit_sink: discard a recovery VC");
    tb_circuit_pkg::discard[PORT_WEST][rvc] <= 1'b1;
    void'(env.add_packet(PORT_WEST, rvc, 3, '{x: 4'd3, y: 4'd1}));
    void'(env.add_packet(PORT_WEST, rvc, 1, '{x: 4'd3, y: 4'd1}));
    repeat (40) @(posedge clk);
    expect_credits(env, PORT_WEST, rvc, "discard");
    check(env.captured.size() == 2, "a discarded flit left the router");
    tb_circuit_pkg::discard[PORT_WEST][rvc] <= 1'b0;
    stop_env();
  endtask

  // Replace a three-flit class 0 packet by an error notice
  task automatic run_circuit_notice();
    router_env env = circuit_env();
    router_packet packet;
    head_t notice;
    int vc = normal_vc(1'b0, 0, NUM_VC, NUM_RVC);
    int sent = 0;
    int waited = 0;
    start_env(env);

    packet = env.add_packet(PORT_LOCAL, vc, 3, '{x: 4'd3, y: 4'd1}, 1'b1);
    wait_switch(PORT_LOCAL, vc, "notice");
    notice = '0;
    notice.ptype = PKT_NOTICE;
    notice.mclass = 1'b1;
    notice.resp = RESP_DECERR;
    notice.dst = '{x: 4'd1, y: 4'd0};
    notice.src = TILE;
    notice.la_port = PORT_NORTH;
    notice.ret = ret_handle_t'(11'h5a5);
    tb_circuit_pkg::notice_vc[PORT_LOCAL] <= VC_W'(vc);
    tb_circuit_pkg::notice_port[PORT_LOCAL] <= PORT_NORTH;
    tb_circuit_pkg::notice_head[PORT_LOCAL] <= notice;
    tb_circuit_pkg::notice_valid[PORT_LOCAL] <= 1'b1;
    while (sent == 0 && waited < 60) begin
      @(negedge clk);
      if (dut.pin[0].notice_sent) sent++;
      @(posedge clk);
      waited++;
    end
    tb_circuit_pkg::notice_valid[PORT_LOCAL] <= 1'b0;
    check(sent == 1, "notice_sent never pulsed");
    repeat (30) @(posedge clk);
    expect_credits(env, PORT_LOCAL, vc, "notice");
    check(env.captured.size() == 1, $sformatf("%0d flits left for a notice", env.captured.size()));
    if (env.captured.size() != 0) begin
      captured_t flit = env.captured[0];
      check(flit.port == PORT_NORTH && flit.sb.kind == FLIT_SINGLE && !flit.sb.poison,
            "notice left on the wrong port or with the wrong kind");
      check(vc_class(flit.sb.vc, NUM_VC, NUM_RVC) && !vc_is_recovery(flit.sb.vc, NUM_VC, NUM_RVC),
            $sformatf("notice on VC %0d, not a class 1 normal VC", flit.sb.vc));
      check(flit.data == FLIT_W'(notice), "notice flit differs from notice_head");
      repeat (5) @(posedge clk);
      check(vc_free_of(PORT_NORTH, flit.sb.vc), "notice did not free its output VC");
    end
    stop_env();
  endtask

  // Send a probe flit through a fully loaded output
  task automatic run_circuit_probe();
    router_env env = circuit_env();
    head_t probe;
    int rvc = recovery_vc(1'b0, 1, NUM_VC, NUM_RVC);
    int waited = 0;
    int taken = 0;
    int data_flits = 0;
    int probes = 0;
    int ports[4] = '{PORT_LOCAL, PORT_WEST, PORT_NORTH, PORT_SOUTH};
    start_env(env);

    // Load the east output from four inputs
    for (int k = 0; k < 5; k++) begin
      foreach (ports[i]) begin
        coord_t dst = '{x: 4'd3, y: 4'd1};
        if (ports[i] == PORT_NORTH) dst = '{x: 4'd1, y: 4'd1};
        if (ports[i] == PORT_SOUTH) dst = '{x: 4'd1, y: 4'd1};
        if (ports[i] == PORT_LOCAL || ports[i] == PORT_WEST) begin
          void'(env.add_packet(
                ports[i], normal_vc(1'($urandom_range(1)), k % NUM_VC, NUM_VC, NUM_RVC), 4, dst));
        end
      end
    end
    repeat (15) @(posedge clk);
    probe = '0;
    probe.ptype = PKT_PROBE;
    probe.ttl = 8'd100;
    probe.dst = '{x: 4'd3, y: 4'd2};
    probe.src = TILE;
    tb_circuit_pkg::send_vc[PORT_EAST] <= VC_W'(rvc);
    tb_circuit_pkg::send_head[PORT_EAST] <= probe;
    tb_circuit_pkg::send_valid[PORT_EAST] <= 1'b1;
    while (taken == 0 && waited < 20) begin
      @(negedge clk);
      if (dut.pout[PORT_EAST].send_ready) taken++;
      check(credit_full_of(PORT_EAST, rvc), "probe VC lost a credit");
      @(posedge clk);
      waited++;
    end
    tb_circuit_pkg::send_valid[PORT_EAST] <= 1'b0;
    $display("circuit_probe: probe taken after %0d cycles under load", waited);
    check(taken == 1, "probe flit not taken within 20 cycles");

    // A probe arriving from the south is taken out of stage 1
    begin
      router_packet arrival;
      int arrivals = 0;
      arrival = env.add_packet(PORT_SOUTH, rvc, 1, '{x: 4'd1, y: 4'd0});
      arrival.sent[0][HEAD_W-1:0] = probe;
      for (int c = 0; c < 30; c++) begin
        @(negedge clk);
        if (dut.pin[3].arrive_valid) begin
          arrivals++;
          check(int'(dut.pin[3].arrive_vc) == rvc && dut.pin[3].arrive_head == probe,
                "probe arrival differs");
        end
        check(!front_valid_of(PORT_SOUTH, rvc), "probe written to the pool");
        @(posedge clk);
      end
      check(arrivals == 1, $sformatf("%0d probe arrivals, expected 1", arrivals));
    end
    repeat (200) @(posedge clk);
    foreach (env.captured[k]) begin
      head_t head = head_t'(env.captured[k].data[HEAD_W-1:0]);
      if (env.captured[k].port != PORT_EAST) continue;
      if (env.captured[k].sb.kind == FLIT_SINGLE && head.ptype == PKT_PROBE) begin
        probes++;
        check(int'(env.captured[k].sb.vc) == rvc && env.captured[k].data == FLIT_W'(probe),
              "probe flit differs from send_head");
      end else begin
        data_flits++;
      end
    end
    check(probes == 1, $sformatf("%0d probe flits left", probes));
    check(data_flits == 40, $sformatf("%0d of 40 data flits left on the east port", data_flits));
    check(credit_full_of(PORT_EAST, rvc), "probe VC credits changed");
    stop_env();
  endtask

  // Drop the rest of a worm whose output link dies
  task automatic run_circuit_cut();
    router_env env = circuit_env();
    router_packet packet;
    int vc = normal_vc(1'b0, 0, NUM_VC, NUM_RVC);
    int sent_before;
    env.knobs.free_delay_min = 100000;
    env.knobs.free_delay_max = 100000;
    start_env(env);

    packet = env.add_packet(PORT_WEST, vc, 12, '{x: 4'd3, y: 4'd1});
    repeat (40) @(posedge clk);
    sent_before = flits_at(env, PORT_EAST);
    check(sent_before == VC_DEPTH, $sformatf(
          "%0d flits left before the cut, expected %0d", sent_before, VC_DEPTH));
    allowed_events.link_died = '1;
    links_may_die = 1'b1;
    soft_link_dead[mesh_index(PORT_EAST)] <= 1'b1;
    expect_credits(env, PORT_WEST, vc, "cut");
    check(flits_at(env, PORT_EAST) == sent_before, "flits left on the dead port");
    packet = env.add_packet(PORT_WEST, vc, 2, '{x: 4'd1, y: 4'd1});
    repeat (30) @(posedge clk);
    check(flits_of(env, packet, PORT_LOCAL, -1) == 2, "VC did not serve a packet after the cut");
    stop_env();
  endtask

  // Reroute a head that won its VC and waits for a credit when the port dies
  // Two packets take every credit of both class 0 VCs at E, which the
  // downstream never frees, so the third head wins a VC without a credit.
  task automatic run_circuit_reroute();
    router_env env = circuit_env();
    router_packet first;
    router_packet second;
    router_packet packet;
    int vc = normal_vc(1'b0, 0, NUM_VC, NUM_RVC);
    int other = normal_vc(1'b0, 1, NUM_VC, NUM_RVC);
    int recovery = recovery_vc(1'b0, 0, NUM_VC, NUM_RVC);
    bit won;
    env.knobs.free_delay_min = 100000;
    env.knobs.free_delay_max = 100000;
    start_env(env);

    first  = env.add_packet(PORT_WEST, vc, VC_DEPTH, '{x: 4'd3, y: 4'd1});
    second = env.add_packet(PORT_WEST, other, VC_DEPTH, '{x: 4'd3, y: 4'd1});
    repeat (40) @(posedge clk);
    check(
        flits_at(env, PORT_EAST) == 2 * VC_DEPTH, $sformatf(
        "%0d flits left before the third head, expected %0d", flits_at(env, PORT_EAST), 2 * VC_DEPTH
        ));
    packet = env.add_packet(PORT_WEST, vc, 3, '{x: 4'd3, y: 4'd1});
    repeat (20) @(posedge clk);
    won = !vc_free_of(PORT_EAST, vc) || !vc_free_of(PORT_EAST, other);
    check(won && !switch_front_of(PORT_WEST, vc), "third head holds no VC at E");

    $display("circuit_reroute: E dies under a head that won its VC");
    allowed_events.link_died = '1;
    links_may_die = 1'b1;
    soft_link_dead[mesh_index(PORT_EAST)] <= 1'b1;
    wait_switch(PORT_WEST, vc, "reroute");
    check(vc_free_of(PORT_EAST, vc) && vc_free_of(PORT_EAST, other), "output VC not given back");
    check(!dut.ovc[2].credit_ok[vc] && !dut.ovc[2].credit_ok[other],
          "credits of E changed by the reroute");
    check(flits_at(env, PORT_EAST) == 2 * VC_DEPTH, "a flit left on the dead port");

    $display("circuit_reroute: the head is bound to a recovery VC at N");
    pulse_bind(PORT_WEST, vc, PORT_NORTH, recovery);
    repeat (30) @(posedge clk);
    check(flits_of(env, packet, PORT_NORTH, recovery) == 3, "rerouted packet did not leave whole");
    stop_env();
  endtask

  // Find the switch grant of a flit from the west port toward an output
  function automatic bit west_grant_at(int port);
    case (port)
      PORT_NORTH: return dut.ovc[1].st_valid && dut.ovc[1].st_in_port == PORT_WEST;
      PORT_EAST: return dut.ovc[2].st_valid && dut.ovc[2].st_in_port == PORT_WEST;
      default: return dut.ovc[3].st_valid && dut.ovc[3].st_in_port == PORT_WEST;
    endcase
  endfunction

  // Raise a link's own dead flag one or two cycles after a grant toward it
  // The flag is forced as a link raises it at heartbeat loss, so the fault
  // map learns of the death only from the link.
  task automatic kill_after_grant(int port, int delay, string what);
    int waited = 0;
    bit granted = 1'b0;
    while (!granted && waited < 60) begin
      @(negedge clk);
      granted = west_grant_at(port);
      @(posedge clk);
      waited++;
    end
    check(granted, $sformatf("%s: no grant toward port %0d", what, port));
    repeat (delay - 1) @(posedge clk);

    // Force after the edge, so the flops of that edge see the flag low
    #1;
    allowed_events.link_died = '1;
    links_may_die = 1'b1;
    case (port)
      PORT_NORTH: force dut.g_link[0].u_link.dead = 1'b1;
      PORT_EAST: force dut.g_link[1].u_link.dead = 1'b1;
      default: force dut.g_link[2].u_link.dead = 1'b1;
    endcase
    $display("%s: port %0d dead %0d cycles after the head's grant at cycle %0d", what, port, delay,
             cycle - delay);
  endtask

  // Bring back heads whose link died just after their grant
  task automatic run_circuit_late();
    router_env env = circuit_env();
    router_packet packet;
    router_packet behind;
    int vc = normal_vc(1'b0, 0, NUM_VC, NUM_RVC);
    int recovery = recovery_vc(1'b0, 0, NUM_VC, NUM_RVC);
    int outputs[2] = '{PORT_EAST, PORT_SOUTH};
    coord_t targets[2] = '{'{x: 4'd3, y: 4'd1}, '{x: 4'd1, y: 4'd3}};
    start_env(env);

    // Kill E one cycle and S two cycles after a head's grant
    for (int delay = 1; delay <= 2; delay++) begin
      string what = $sformatf("circuit_late delay %0d", delay);
      int port = outputs[delay-1];
      packet = env.add_packet(PORT_WEST, vc, 3, targets[delay-1]);
      kill_after_grant(port, delay, what);
      wait_switch(PORT_WEST, vc, what);
      check(flits_at(env, port) == 0, $sformatf("%s: a flit left on the dead link", what));
      check(vc_free_of(port, normal_vc(1'b0, 0, NUM_VC, NUM_RVC))
            && vc_free_of(port, normal_vc(1'b0, 1, NUM_VC, NUM_RVC)),
            $sformatf("%s: the recalled head kept its output VC", what));
      $display("%s: the head is back and bound to a recovery VC at N", what);
      pulse_bind(PORT_WEST, vc, PORT_NORTH, recovery);
      repeat (30) @(posedge clk);
      check(flits_of(env, packet, PORT_NORTH, recovery) == 3, $sformatf(
            "%s: the packet did not leave whole on N", what));
      expect_credits(env, PORT_WEST, vc, what);
      repeat (20) @(posedge clk);
      check(credit_full_of(PORT_NORTH, recovery), $sformatf("%s: recovery credits lost", what));
    end

    // Kill N under a single-flit packet with a packet to the NI behind it
    $display("circuit_late: single-flit packet toward N with a packet to the NI behind it");
    packet = env.add_packet(PORT_WEST, vc, 1, '{x: 4'd1, y: 4'd0});
    behind = env.add_packet(PORT_WEST, vc, 2, '{x: 4'd1, y: 4'd1});
    kill_after_grant(PORT_NORTH, 2, "circuit_late single");
    wait_switch(PORT_WEST, vc, "circuit_late single");
    check(flits_at(env, PORT_NORTH) == 6, "circuit_late single: a flit left on the dead link");
    check(flits_at(env, PORT_LOCAL) == 0, "circuit_late single: the packet behind left early");
    tb_circuit_pkg::sink_packet[PORT_WEST][vc] <= 1'b1;
    @(posedge clk);
    tb_circuit_pkg::sink_packet[PORT_WEST][vc] <= 1'b0;
    repeat (30) @(posedge clk);
    check(flits_of(env, behind, PORT_LOCAL, -1) == 2 && flits_at(env, PORT_LOCAL) == 2,
          "circuit_late single: the packet behind did not leave exactly once");
    expect_credits(env, PORT_WEST, vc, "circuit_late single");
    stop_env();
  endtask

  // Close an open packet with a poisoned tail once its input link dies
  task automatic run_circuit_close();
    router_env env = circuit_env();
    router_packet packet;
    int vc = normal_vc(1'b1, 1, NUM_VC, NUM_RVC);
    int waited = 0;
    int count;
    captured_t last;
    start_env(env);

    packet = env.add_packet(PORT_WEST, vc, 40, '{x: 4'd3, y: 4'd1});
    while (flits_at(
        env, PORT_EAST
    ) < 5 && waited < 100) begin
      @(posedge clk);
      waited++;
    end
    allowed_events.link_died = '1;
    links_may_die = 1'b1;
    soft_link_dead[mesh_index(PORT_WEST)] <= 1'b1;
    repeat (100) @(posedge clk);
    count = flits_at(env, PORT_EAST);
    check(count > 5 && count < 40, $sformatf("%0d flits of 40 left", count));
    last = env.captured[env.captured.size()-1];
    check(last.port == PORT_EAST && last.sb.kind == FLIT_TAIL && last.sb.poison && last.data == '0,
          "packet not closed by a poisoned tail");
    check(flits_of(env, packet, PORT_EAST, int'(last.sb.vc)) == count - 1,
          "flits before the tail differ");
    check(vc_free_of(PORT_EAST, int'(last.sb.vc)), "closed packet kept its output VC");
    $display("circuit_close: %0d flits, then a poisoned tail", count - 1);
    stop_env();
  endtask

  // Slot faults of the sweep test in the east input pool
  // Slot A holds a sideband bit stuck at 1. Slot B holds a word bit that is
  // slow to rise, so a write of 1 leaves it at 0. Both slots start in VCs
  // that carry no traffic.
  localparam int EAST_SLOTS = lnc_ibuf_pkg::pool_slot_count(NUM_VC, NUM_RVC, VC_DEPTH, RVC_DEPTH, 1'b0);
  localparam int SLOT_A = lnc_ibuf_pkg::vc_first_slot(normal_vc(1'b0, NUM_VC - 1, NUM_VC, NUM_RVC), NUM_VC,
                                        NUM_RVC, VC_DEPTH, RVC_DEPTH, 1'b0) + 2;
  localparam int SLOT_B = lnc_ibuf_pkg::vc_first_slot(normal_vc(1'b1, 0, NUM_VC, NUM_RVC), NUM_VC, NUM_RVC,
                                        VC_DEPTH, RVC_DEPTH, 1'b0) + 5;
  localparam int SIDE_BIT_A = 2;
  localparam int WORD_BIT_B = 3;
  localparam int MACRO_WORDS = 64;

  bit slot_faults_on = 1'b0;
  logic [63:0] shadow_b;
  logic stored_b;
  int retired_at_a = -1;
  int retired_at_b = -1;
  int retired_other = 0;
  int takes_cancelled = 0;
  int takes_done = 0;

  // Follow the writes into slot B and keep its slow bit
  always @(posedge clk) begin
    if (slot_faults_on && dut.g_input[PORT_EAST].u_ibuf.ram_write_en &&
        int'(dut.g_input[PORT_EAST].u_ibuf.ram_write_slot) == SLOT_B) begin
      shadow_b <= dut.g_input[PORT_EAST].u_ibuf.ram_write_data[63:0];
      stored_b <= stored_b & dut.g_input[PORT_EAST].u_ibuf.ram_write_data[WORD_BIT_B];
    end
  end

  // Record the retirements and takes of the east pool
  always @(posedge clk) begin
    if (rst_n && dut.g_input[PORT_EAST].bist.retire_valid &&
        dut.g_input[PORT_EAST].bist.retire_done) begin
      if (int'(dut.g_input[PORT_EAST].bist.retire_slot) == SLOT_A) retired_at_a = cycle;
      else if (int'(dut.g_input[PORT_EAST].bist.retire_slot) == SLOT_B) retired_at_b = cycle;
      else retired_other++;
      $display("[%0d] east pool retired slot %0d", cycle, dut.g_input[PORT_EAST].bist.retire_slot);
    end
    if (rst_n && dut.g_input[PORT_EAST].bist.take_done) begin
      takes_done++;
      if (dut.g_input[PORT_EAST].bist.take_cancel) takes_cancelled++;
    end
  end

  task automatic place_slot_faults();
    stored_b = 1'b0;
    shadow_b = '0;
    slot_faults_on = 1'b1;
    force dut.g_input[PORT_EAST].u_ibuf.side_q[SLOT_A][SIDE_BIT_A] = 1'b1;
    force dut.g_input[PORT_EAST].u_ibuf.u_ram.g_macros.g_bank[SLOT_B/MACRO_WORDS].g_slice[0].u_macro.memory[SLOT_B%MACRO_WORDS] =
        (shadow_b & ~(64'(1) << WORD_BIT_B)) | (64'(stored_b) << WORD_BIT_B);
  endtask

  // Find two slot faults in VCs without traffic within one sweep
  // The east input carries no traffic while the other four inputs are
  // loaded, so every take at the east pool after the first retirement lends
  // by recall.
  task automatic run_bist_sweep(router_knobs knobs);
    router_env env;
    int injected;
    int sweep;
    int bound;
    int c;
    sweep = 2 * (EAST_SLOTS - 1) * int'(router_cfg.bist_period);
    bound = sweep + int'(router_cfg.bist_period);
    knobs.quiet = '0;
    knobs.quiet[PORT_EAST] = 1'b1;
    knobs.inject_percent = 20;
    allowed_events.slot_retired = '1;
    env = new(knobs);
    $display("bist_sweep: BIST_PERIOD %0d, BIST_RETENTION %0d, east pool %0d slots, sweep %0d cycles",
             router_cfg.bist_period, router_cfg.bist_retention, EAST_SLOTS, sweep);
    $display("bist_sweep: stuck-at-1 in sideband bit %0d of slot %0d, slow-to-rise word bit %0d of slot %0d",
             SIDE_BIT_A, SLOT_A, WORD_BIT_B, SLOT_B);
    repeat (2000) run_cycle(env);
    place_slot_faults();
    injected = cycle;
    c = 0;
    while ((retired_at_a < 0 || retired_at_b < 0) && cycle - injected <= bound) begin
      run_cycle(env);
      c++;
      if (c % 10000 == 0) begin
        $display("bist_sweep: %0d cycles after the faults, %0d packets received, %0d takes, %0d recalls",
                 c, env.packets_received, takes_done, env.recalls);
      end
    end
    if (retired_at_a < 0) env.fail($sformatf("slot %0d not retired within %0d cycles", SLOT_A, bound));
    else $display("bist_sweep: stuck-at fault in slot %0d retired %0d cycles after it appeared",
                  SLOT_A, retired_at_a - injected);
    if (retired_at_b < 0) env.fail($sformatf("slot %0d not retired within %0d cycles", SLOT_B, bound));
    else $display("bist_sweep: transition fault in slot %0d retired %0d cycles after it appeared",
                  SLOT_B, retired_at_b - injected);
    if (retired_other != 0) env.fail($sformatf("%0d healthy slots retired", retired_other));
    if (takes_cancelled != 0) env.fail($sformatf("%0d takes cancelled at the east pool", takes_cancelled));
    if (slot_port_failed != '0) env.fail($sformatf("port failed: %b", slot_port_failed));
    if (env.recalls == 0 || env.yields != env.recalls) begin
      env.fail($sformatf("%0d recalls, %0d answered", env.recalls, env.yields));
    end
    drain(env);
    $display("bist_sweep: %0d takes at the east pool, %0d cancelled, %0d recalls answered",
             takes_done, takes_cancelled, env.yields);
    report(env, "bist_sweep");
  endtask

  initial begin
    router_knobs knobs;
    string test;
    knobs = new();
    if (!$value$plusargs("test=%s", test)) test = "random";
    $display("tb_lnc_router: test %s", test);
    if (test == "bist_sweep") begin
      router_cfg.bist_enable = 1'b1;
      watchdog_cycles = SWEEP_WATCHDOG_CYCLES;
    end
    if (test == "fault") begin
      // Fuse no neighbor's link back to this router, which would fuse this
      // router's own link as well
      for (int m = 0; m < NUM_MESH_PORTS; m++) begin
        fuse_neighbor_links[m] = 4'($urandom()) & ~(4'(1) << ((m + 2) % NUM_MESH_PORTS));
      end
    end
    reset_dut();
    case (test)
      "random": begin
        run_random(knobs, "random");
      end
      "back_to_back": begin
        knobs.one_vc = 1'b1;
        knobs.inject_percent = 60;
        knobs.single_percent = 50;
        knobs.max_length = 3;
        run_random(knobs, "back_to_back");
      end
      "saturate": begin
        knobs.inject_percent = 100;
        knobs.free_delay_max = 20;
        run_random(knobs, "saturate");
      end
      "fault": begin
        run_fault(knobs);
      end
      "latency": begin
        run_latency();
      end
      "age": run_age();
      "circuit_bind": run_circuit_bind();
      "circuit_hold": run_circuit_hold(1'b0);
      "circuit_rewind": run_circuit_hold(1'b1);
      "circuit_sink": run_circuit_sink();
      "circuit_notice": run_circuit_notice();
      "circuit_probe": run_circuit_probe();
      "circuit_cut": run_circuit_cut();
      "circuit_close": run_circuit_close();
      "circuit_reroute": run_circuit_reroute();
      "circuit_late": run_circuit_late();
      "bist_sweep": run_bist_sweep(knobs);
      default: $fatal(1, "unknown test %s", test);
    endcase
    failures += circuit_errors;
    if (failures != 0) $fatal(1, "FAIL router_%s with %0d errors", test, failures);
    $display("PASS router_%s", test);
    $finish;
  end

endmodule
