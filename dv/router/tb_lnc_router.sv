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
  localparam int REPORT_CYCLES = 5000;
  localparam int HOP_CYCLES = 4;
  localparam int ROUTER_CYCLES = 3;
  localparam int LATENCY_GAP = 20;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int cycle = 0;
  int failures = 0;

  // Router ports
  router_events_t events;
  logic [3:0] link_dead;
  logic [3:0] link_rx_valid;
  logic [3:0][LINK_W-1:0] link_rx_word;
  logic [3:0] link_tx_valid;
  logic [3:0][LINK_W-1:0] link_tx_word;
  fault_map_t fault_map = '0;

  lnc_flit_if #(.FLIT_W(FLIT_W)) inject ();
  lnc_credit_if inject_credit ();
  lnc_flit_if #(.FLIT_W(FLIT_W)) eject ();
  lnc_credit_if eject_credit ();

  // Neighbor link ends
  lnc_flit_if #(.FLIT_W(FLIT_W)) neighbor_tx_flit[NUM_MESH_PORTS] ();
  lnc_credit_if neighbor_tx_credit[NUM_MESH_PORTS] ();
  lnc_circ_if neighbor_tx_circ[NUM_MESH_PORTS] ();
  lnc_flit_if #(.FLIT_W(FLIT_W)) neighbor_rx_flit[NUM_MESH_PORTS] ();
  lnc_credit_if neighbor_rx_credit[NUM_MESH_PORTS] ();
  lnc_circ_if neighbor_rx_circ[NUM_MESH_PORTS] ();
  lnc_link_ctl_if neighbor_ctl[NUM_MESH_PORTS] ();

  // Flat testbench view
  flits_t drive_flits;
  credits_t drive_credits;
  flits_t out_flits;
  credits_t in_credits;
  bit [NUM_PORTS-1:0] link_ready;

  always #5 clk = ~clk;

  // Count cycles and stop a hung run
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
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
      .clk          (clk),
      .rst_n        (rst_n),
      .tile         (TILE),
      .cfg          (MESH_CFG_RESET),
      .fault_map    (fault_map),
      .events       (events),
      .link_dead    (link_dead),
      .link_rx_valid(link_rx_valid),
      .link_rx_word (link_rx_word),
      .link_tx_valid(link_tx_valid),
      .link_tx_word (link_tx_word),
      .inject       (inject),
      .inject_credit(inject_credit),
      .eject        (eject),
      .eject_credit (eject_credit)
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
      if (events != '0) begin
        failures++;
        $error("unexpected router event %h", events);
      end
      if (link_dead != '0) begin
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
  endtask

  task automatic reset_dut();
    rst_n <= 1'b0;
    drive_flits <= '0;
    drive_credits <= '0;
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

  // Mark heads toward dead links and hold heads whose port died here
  task automatic run_fault(router_knobs knobs);
    router_env env = new(knobs);
    router_packet stuck[$];
    env.faults.neighbor_dead = $urandom();
    fault_map <= env.faults;
    for (int c = 1; c <= RUN_CYCLES / 4; c++) run_cycle(env);
    drain(env);

    // Kill the east link here and send heads into it
    env.faults.own_dead[mesh_index(PORT_EAST)] = 1'b1;
    fault_map <= env.faults;
    run_cycle(env);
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
    $display("fault: %0d heads held at the dead port, other traffic delivered", env.held.size());
    report(env, "fault");
  endtask

  initial begin
    router_knobs knobs = new();
    string test;
    if (!$value$plusargs("test=%s", test)) test = "random";
    $display("tb_lnc_router: test %s", test);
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
      default: $fatal(1, "unknown test %s", test);
    endcase
    if (failures != 0) $fatal(1, "FAIL router_%s with %0d errors", test, failures);
    $display("PASS router_%s", test);
    $finish;
  end

endmodule
