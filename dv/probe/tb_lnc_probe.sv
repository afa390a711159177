// Probe unit testbench

module tb_lnc_probe;
  import lnc_pkg::*;

  localparam int NUM_VC = NUM_VC_DEFAULT;
  localparam int NUM_RVC = NUM_RVC_DEFAULT;
  localparam int NVC = NUM_CLASSES * (NUM_VC + NUM_RVC);
  localparam int WATCHDOG_CYCLES = 20000;
  localparam int WAIT_CYCLES = 200;

  // Recovery and normal VC numbers of the default build
  localparam logic [VC_W-1:0] R0 = 4'd2;
  localparam logic [VC_W-1:0] R1 = 4'd3;
  localparam logic [VC_W-1:0] R2 = 4'd4;
  localparam logic [VC_W-1:0] N0 = 4'd0;
  localparam logic [VC_W-1:0] N1_0 = 4'd5;
  localparam logic [VC_W-1:0] R1_0 = 4'd7;

  // Mesh indices and router ports
  localparam int MN = 0;
  localparam int ME = 1;
  localparam int MS = 2;
  localparam int MW = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int cycle = 0;
  int failures = 0;
  string test_name;

  coord_t tile;
  mesh_cfg_t cfg;
  probe_events_t events;

  lnc_fault_if faults ();
  lnc_circ_if rx_circ[NUM_MESH_PORTS] ();
  lnc_circ_if tx_circ[NUM_MESH_PORTS] ();
  lnc_probe_in_if #(.NVC(NVC)) pin[NUM_PORTS] ();
  lnc_probe_out_if #(.NVC(NVC)) pout[NUM_PORTS] ();
  lnc_ivc_if #(.NVC(NVC)) ivc[NUM_PORTS] ();
  lnc_ovc_if #(.NVC(NVC)) ovc[NUM_PORTS] ();

  // Values the testbench drives
  fault_map_t fault_map;
  circ_msg_t [3:0] rx_msg;
  logic [4:0] arrive_valid;
  logic [4:0][VC_W-1:0] arrive_vc;
  head_t [4:0] arrive_head;
  logic [4:0][NVC-1:0] switch_front;
  logic [2:0] probe_k;
  logic [4:0] peek_grant;
  logic [4:0] peek_head_valid;
  head_t [4:0] peek_head;
  logic [4:0] notice_sent;
  logic [4:0][NVC-1:0] credit_full;
  logic [4:0][NVC-1:0] front_valid;
  flit_kind_e [4:0][NVC-1:0] front_kind;
  logic [4:0] read_valid;
  logic [4:0][VC_W-1:0] read_vc;
  logic [4:0] st_valid;
  logic [4:0][VC_W-1:0] st_vc;
  logic [4:0] st_tail;

  // What the unit sends, collected in order
  typedef struct {
    int port;
    logic [VC_W-1:0] vc;
    port_e out_port;
    logic [VC_W-1:0] out_vc;
  } bind_t;

  typedef struct {
    logic [VC_W-1:0] vc;
    head_t head;
  } probe_t;

  circ_msg_t tx_seen[4][$];
  probe_t probe_seen[4][$];
  bind_t bind_seen[$];
  int rewinds[5][NVC];
  // Discard of the cycle before, as the allocator registers it
  logic discard_seen[5][NVC];
  int sinks[5][NVC];
  // Cycles with the discard of a VC set
  int discards[5][NVC];
  int releases[5][NVC];
  int count_launched;
  int count_nack;
  int count_kill;
  int count_notice;
  int count_dropped;

  // Circuit tags as the neighbors see them
  // As the upstream router of an input port the testbench holds a tag from its
  // probe until NACK, its own ABORT, or COMPLETE and the tail. As the router
  // behind an output it holds the unit's tag from the probe until its own NACK,
  // the unit's ABORT, or its own COMPLETE and the tail.
  localparam int TAGS = lnc_probe_pkg::CIRCUIT_TAGS;
  bit up_held[4][NVC][TAGS];
  bit up_cpl[4][NVC][TAGS];
  bit up_tail[4][NVC][TAGS];
  bit up_last[4][NVC];
  bit down_held[4][NVC][TAGS];
  bit down_cpl[4][NVC][TAGS];
  bit down_tail[4][NVC][TAGS];
  bit down_last[4][NVC];

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL %s watchdog expired at cycle %0d", test_name, cycle);
      $finish;
    end
  end

  assign faults.map = fault_map;
  assign faults.reach = '1;

  // Flag a change of the fault map for one cycle
  fault_map_t fault_map_q;
  always_ff @(posedge clk) fault_map_q <= fault_map;
  assign faults.changed = fault_map != fault_map_q;

  for (genvar m = 0; m < 4; m++) begin : g_mesh
    assign rx_circ[m].msg   = rx_msg[m];
    assign tx_circ[m].ready = 1'b1;
  end

  logic [4:0] peek_valid_seen;
  logic [4:0][VC_W-1:0] peek_vc_seen;
  logic [4:0] notice_valid_seen;
  logic [4:0][VC_W-1:0] notice_vc_seen;

  for (genvar p = 0; p < 5; p++) begin : g_port
    assign peek_valid_seen[p] = pin[p].peek_valid;
    assign peek_vc_seen[p] = pin[p].peek_vc;
    assign notice_valid_seen[p] = pin[p].notice_valid;
    assign notice_vc_seen[p] = pin[p].notice_vc;
    assign pin[p].arrive_valid = arrive_valid[p];
    assign pin[p].arrive_vc = arrive_vc[p];
    assign pin[p].arrive_head = arrive_head[p];
    assign pin[p].switch_front = switch_front[p];
    assign pin[p].peek_grant = peek_grant[p];
    assign pin[p].peek_head_valid = peek_head_valid[p];
    assign pin[p].peek_poison = 1'b0;
    assign pin[p].peek_head = peek_head[p];
    assign pin[p].held_none = ~pin[p].hold;
    assign pin[p].notice_sent = notice_sent[p];
    assign pout[p].send_ready = pout[p].send_valid;
    assign pout[p].credit_full = credit_full[p];
    assign ivc[p].front_valid = front_valid[p];
    assign ivc[p].front_kind = front_kind[p];
    assign ivc[p].front_port = '{default: PORT_LOCAL};
    assign ivc[p].front_prio = '0;
    assign ivc[p].front_switch = '0;
    assign ivc[p].read_valid = read_valid[p];
    assign ivc[p].read_vc = read_vc[p];
    assign ovc[p].vc_free = '0;
    assign ovc[p].credit_ok = '0;
    assign ovc[p].port_ready = 1'b1;
    assign ovc[p].va_valid = 1'b0;
    assign ovc[p].va_vc = '0;
    assign ovc[p].st_valid = st_valid[p];
    assign ovc[p].st_in_port = PORT_LOCAL;
    assign ovc[p].st_vc = st_vc[p];
    assign ovc[p].st_tail = st_tail[p];
  end

  lnc_probe #(
      .NUM_VC (NUM_VC),
      .NUM_RVC(NUM_RVC)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .tile   (tile),
      .cfg    (cfg),
      .faults (faults),
      .rx_circ(rx_circ),
      .tx_circ(tx_circ),
      .pin    (pin),
      .pout   (pout),
      .ivc    (ivc),
      .ovc    (ovc),
      .events (events)
  );

  // Collect messages, probes, binds and pulses
  for (genvar m = 0; m < 4; m++) begin : g_collect
    always @(posedge clk) begin
      if (rst_n && tx_circ[m].msg.op != CIRC_NONE) begin
        tx_seen[m].push_back(tx_circ[m].msg);
        note_unit_msg(m, tx_circ[m].msg);
      end
      if (rst_n && pout[m+1].send_valid) begin
        probe_seen[m].push_back('{vc: pout[m+1].send_vc, head: pout[m+1].send_head});
        note_unit_probe(m, pout[m+1].send_vc, tag_of(pout[m+1].send_head));
      end
      if (rst_n && read_valid[m+1] && front_kind[m+1][read_vc[m+1]][1]) begin
        note_tail(1'b1, m, read_vc[m+1]);
      end
      if (rst_n && st_valid[m+1] && st_tail[m+1]) note_tail(1'b0, m, st_vc[m+1]);
      if (rst_n && fault_map.own_dead[m]) drop_tags(m);
    end
  end

  for (genvar p = 0; p < 5; p++) begin : g_collect_port
    always @(posedge clk) begin
      if (rst_n) begin
        for (int v = 0; v < NVC; v++) begin
          if (pin[p].bind_load[v]) begin
            bind_seen.push_back('{port: p, vc: VC_W'(v), out_port: pin[p].bind_port[v],
                                out_vc: pin[p].bind_vc[v]});
          end
          if (pin[p].bind_load[v] && (pin[p].discard[v] || discard_seen[p][v])) begin
            fail($sformatf("port %0d VC %0d bound while its discard is on", p, v));
          end
          discard_seen[p][v] <= pin[p].discard[v];
          if (pin[p].discard[v]) discards[p][v]++;
          if (pin[p].rewind[v]) rewinds[p][v]++;
          if (pin[p].sink_packet[v]) sinks[p][v]++;
          if (pin[p].release_held[v]) releases[p][v]++;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      count_launched += int'(events.launched);
      count_nack += int'(events.nack);
      count_kill += int'(events.kill);
      count_notice += int'(events.decerr_notice);
      count_dropped += int'(events.class1_dropped);
    end
  end

  // ---------------------------------------------------------------- helpers

  task automatic fail(string what);
    failures++;
    $display("FAIL %s cycle %0d: %s", test_name, cycle, what);
  endtask

  // Circuit tag of a probe head
  function automatic logic tag_of(head_t h);
    probe_head_t p;
    p = probe_head_t'(h);
    return p.tag;
  endfunction

  // Table indices of a hop VC and tag
  function automatic int rv_of(logic [VC_W-1:0] vc);
    return vc >= VC_W'(NUM_VC + NUM_RVC) ? int'(vc) - 2 * NUM_VC : int'(vc) - NUM_VC;
  endfunction

  function automatic int rec_index(int m, logic [VC_W-1:0] vc, int tag);
    return (m * NUM_CLASSES * NUM_RVC + rv_of(vc)) * TAGS + tag;
  endfunction

  function automatic int out_index(int port, logic [VC_W-1:0] vc, int tag);
    return (port * NUM_CLASSES * NUM_RVC + rv_of(vc)) * TAGS + tag;
  endfunction

  // Lowest tag of a VC that the testbench does not hold as the upstream router
  function automatic int up_free_tag(int m, logic [VC_W-1:0] vc);
    for (int t = 0; t < TAGS; t++) begin
      if (!up_held[m][vc][t]) return t;
    end
    return -1;
  endfunction

  // Free the tags of both ends of a hop once its last message and its tail have passed
  task automatic settle_tags(int m, logic [VC_W-1:0] vc);
    for (int t = 0; t < TAGS; t++) begin
      if (up_held[m][vc][t] && up_cpl[m][vc][t] && up_tail[m][vc][t]) up_held[m][vc][t] = 1'b0;
      if (down_held[m][vc][t] && down_cpl[m][vc][t] && down_tail[m][vc][t]) begin
        down_held[m][vc][t] = 1'b0;
      end
    end
  endtask

  // Follow a message of the unit on mesh port m
  task automatic note_unit_msg(int m, circ_msg_t msg);
    case (msg.op)
      CIRC_NACK: up_held[m][msg.vc][msg.tag] = 1'b0;
      CIRC_COMPLETE: up_cpl[m][msg.vc][msg.tag] = 1'b1;
      CIRC_ABORT: down_held[m][msg.vc][msg.tag] = 1'b0;
      default: ;
    endcase
    settle_tags(m, msg.vc);
  endtask

  // Check that a probe of the unit takes a tag that the testbench does not hold
  // The unit frees its entry a few cycles after the hop ends here, so the
  // tests check the exact tag where it matters.
  task automatic note_unit_probe(int m, logic [VC_W-1:0] vc, logic tag);
    if (down_held[m][vc][tag]) begin
      fail($sformatf("probe on port %0d VC %0d takes tag %0d, which is still held", m, vc, tag));
    end
    down_held[m][vc][tag] = 1'b1;
    down_cpl[m][vc][tag]  = 1'b0;
    down_tail[m][vc][tag] = 1'b0;
    down_last[m][vc]      = tag;
  endtask

  // Give a tail to the circuit of the VC that still owns data
  task automatic note_tail(bit upstream, int m, logic [VC_W-1:0] vc);
    for (int t = 0; t < TAGS; t++) begin
      if (upstream && up_held[m][vc][t] && !up_tail[m][vc][t]) begin
        up_tail[m][vc][t] = 1'b1;
        break;
      end
      if (!upstream && down_held[m][vc][t] && !down_tail[m][vc][t]) begin
        down_tail[m][vc][t] = 1'b1;
        break;
      end
    end
    settle_tags(m, vc);
  endtask

  // A dead link ends every hop on it
  task automatic drop_tags(int m);
    for (int v = 0; v < NVC; v++) begin
      for (int t = 0; t < TAGS; t++) begin
        up_held[m][v][t]   = 1'b0;
        down_held[m][v][t] = 1'b0;
      end
    end
  endtask

  task automatic clear_tags();
    up_held   = '{default: 1'b0};
    up_cpl    = '{default: 1'b0};
    up_tail   = '{default: 1'b0};
    up_last   = '{default: 1'b0};
    down_held = '{default: 1'b0};
    down_cpl  = '{default: 1'b0};
    down_tail = '{default: 1'b0};
    down_last = '{default: 1'b0};
  endtask

  // Take a tag for a probe that the testbench sends into the unit
  function automatic head_t tagged_probe(int m, logic [VC_W-1:0] vc, head_t h, int tag);
    probe_head_t p;
    p = probe_head_t'(h);
    p.tag = tag < 0 ? 1'(up_free_tag(m, vc)) : 1'(tag);
    return head_t'(p);
  endfunction

  task automatic hold_up_tag(int m, logic [VC_W-1:0] vc, head_t h);
    logic tag;
    tag = tag_of(h);
    if (up_held[m][vc][tag]) fail($sformatf("probe into port %0d VC %0d on held tag %0d", m, vc, tag));
    up_held[m][vc][tag] = 1'b1;
    up_cpl[m][vc][tag]  = 1'b0;
    up_tail[m][vc][tag] = 1'b0;
    up_last[m][vc]      = tag;
  endtask

  // Present a probe on mesh input m for one cycle, the caller ticks
  task automatic offer_probe(int m, logic [VC_W-1:0] vc, head_t h, int tag = -1);
    head_t with_tag;
    with_tag = tagged_probe(m, vc, h, tag);
    hold_up_tag(m, vc, with_tag);
    arrive_valid[m+1] = 1'b1;
    arrive_vc[m+1] = vc;
    arrive_head[m+1] = with_tag;
  endtask

  // Message into the unit on mesh port m, with the tag of the hop it names
  // ABORT travels with the probes, so it names the testbench's own tag, and
  // every other message names the tag of the unit's probe.
  function automatic circ_msg_t msg_in(int m, circ_op_e op, logic [VC_W-1:0] vc,
                                       logic [7:0] info = '0, cause_t cause = '0,
                                       logic cut = 1'b0, int tag = -1);
    circ_msg_t msg;
    msg = '0;
    msg.op = op;
    msg.vc = vc;
    msg.tag = tag >= 0 ? 1'(tag) : (op == CIRC_ABORT ? up_last[m][vc] : down_last[m][vc]);
    msg.cause = cause;
    msg.cut = cut;
    msg.info = info;
    return msg;
  endfunction

  // Follow a message of the testbench into the unit
  task automatic note_tb_msg(int m, circ_msg_t msg);
    case (msg.op)
      CIRC_NACK: down_held[m][msg.vc][msg.tag] = 1'b0;
      CIRC_COMPLETE: down_cpl[m][msg.vc][msg.tag] = 1'b1;
      CIRC_ABORT: up_held[m][msg.vc][msg.tag] = 1'b0;
      default: ;
    endcase
    settle_tags(m, msg.vc);
  endtask

  // Present messages on several ports for one cycle, the caller ticks
  task automatic offer_msg(int m, circ_msg_t msg);
    note_tb_msg(m, msg);
    rx_msg[m] = msg;
  endtask

  task automatic tick(int n = 1);
    repeat (n) @(posedge clk);
    #1;
  endtask

  // Probe of a packet switched at tile src; launch names its switch context and sequence
  function automatic head_t probe_head(coord_t src, coord_t dst, logic [7:0] ttl,
                                       logic [3:0] detour, logic [2:0] u, logic hold,
                                       logic [5:0] launch, logic [3:0] age);
    return probe_launch(src, SWITCH_CONTEXT_W'(launch), LAUNCH_SEQ_W'(launch), dst, ttl, detour,
                        u, hold, age, probe_k);
  endfunction

  function automatic head_t probe_launch(coord_t switch_tile, logic [SWITCH_CONTEXT_W-1:0] switch_context,
                                         logic [LAUNCH_SEQ_W-1:0] launch_seq, coord_t dst, logic [7:0] ttl,
                                         logic [3:0] detour, logic [2:0] u, logic hold,
                                         logic [3:0] age, logic [2:0] k);
    probe_head_t h;
    h = '0;
    h.ttl = ttl;
    h.detour = detour;
    h.uncommitted = u;
    h.hold = hold;
    h.k = k;
    h.ptype = PKT_PROBE;
    h.switch_context = switch_context;
    h.launch_seq = launch_seq;
    h.age = age;
    h.switch_tile = switch_tile;
    h.dst = dst;
    return head_t'(h);
  endfunction

  // Probe fields of a head seen on a link
  function automatic probe_head_t launch_of(head_t h);
    return probe_head_t'(h);
  endfunction

  function automatic coord_t at(int x, int y);
    coord_t c;
    c.x = 4'(x);
    c.y = 4'(y);
    return c;
  endfunction

  // Present one probe flit on mesh input m, on the lowest free tag unless one is given
  task automatic send_probe(int m, logic [VC_W-1:0] vc, head_t h, int tag = -1);
    offer_probe(m, vc, h, tag);
    tick();
    arrive_valid[m+1] = 1'b0;
  endtask

  // Deliver one circuit message from the neighbor on mesh port m
  task automatic send_msg(int m, circ_op_e op, logic [VC_W-1:0] vc, logic [7:0] info = '0,
                          cause_t cause = '0, logic cut = 1'b0, int tag = -1);
    offer_msg(m, msg_in(m, op, vc, info, cause, cut, tag));
    tick();
    rx_msg[m] = '0;
  endtask

  task automatic send_nack(int m, logic [VC_W-1:0] vc, logic [1:0] u, logic [7:0] ttl,
                           logic busy = 1'b0, int tag = -1);
    cause_t cause;
    cause = '0;
    cause.busy = busy;
    cause.ttl = u[0];
    send_msg(m, CIRC_NACK, vc, ttl, cause, u[1], tag);
  endtask

  // Wait for the next message on mesh port m and compare it
  // A message toward the testbench's probes names its tag, and ABORT the tag
  // of the unit's probe, unless the test gives one.
  task automatic expect_msg(int m, circ_op_e op, logic [VC_W-1:0] vc, int info = -1,
                            output circ_msg_t seen, input int tag = -1);
    int waited;
    int expected_tag;
    expected_tag = tag >= 0 ? tag : int'(op == CIRC_ABORT ? down_last[m][vc] : up_last[m][vc]);
    waited = 0;
    while (tx_seen[m].size() == 0 && waited < WAIT_CYCLES) begin
      tick();
      waited++;
    end
    if (tx_seen[m].size() == 0) begin
      fail($sformatf("no %s on port %0d VC %0d", op.name(), m, vc));
      seen = '0;
      return;
    end
    seen = tx_seen[m].pop_front();
    if (seen.op != op || seen.vc != vc || int'(seen.tag) != expected_tag
        || (info >= 0 && int'(seen.info) != info)) begin
      fail($sformatf(
           "port %0d expected %s VC %0d tag %0d info %0d, saw %s VC %0d tag %0d info %0d",
           m,
           op.name(),
           vc,
           expected_tag,
           info,
           seen.op.name(),
           seen.vc,
           seen.tag,
           seen.info
           ));
    end else begin
      $display("  cycle %0d: %s on port %0d VC %0d tag %0d info %0d", cycle, op.name(), m, vc,
               seen.tag, seen.info);
    end
  endtask

  task automatic expect_probe(int m, logic [VC_W-1:0] vc, output head_t seen, input int tag = -1);
    int waited;
    probe_t p;
    waited = 0;
    while (probe_seen[m].size() == 0 && waited < WAIT_CYCLES) begin
      tick();
      waited++;
    end
    if (probe_seen[m].size() == 0) begin
      fail($sformatf("no probe on port %0d", m));
      seen = '0;
      return;
    end
    p = probe_seen[m].pop_front();
    seen = p.head;
    if (p.vc != vc || p.head.ptype != PKT_PROBE || (tag >= 0 && int'(tag_of(p.head)) != tag)) begin
      fail($sformatf("probe on port %0d VC %0d tag %0d, expected VC %0d tag %0d", m, p.vc,
                     tag_of(p.head), vc, tag));
    end else begin
      $display("  cycle %0d: probe on port %0d VC %0d tag %0d ttl %0d u %0d detour %0d hold %0d",
               cycle, m, p.vc, tag_of(p.head), p.head.ttl, p.head.uncommitted,
               p.head.detour, p.head.hold);
    end
  endtask

  // Wait for a probe on any recovery VC of mesh port m
  task automatic expect_probe_any(int m, output logic [VC_W-1:0] vc, output head_t seen);
    int waited;
    probe_t p;
    waited = 0;
    while (probe_seen[m].size() == 0 && waited < WAIT_CYCLES) begin
      tick();
      waited++;
    end
    if (probe_seen[m].size() == 0) begin
      fail($sformatf("no probe on port %0d", m));
      vc   = '0;
      seen = '0;
      return;
    end
    p = probe_seen[m].pop_front();
    vc = p.vc;
    seen = p.head;
    $display("  cycle %0d: probe on port %0d VC %0d tag %0d ttl %0d u %0d detour %0d hold %0d",
             cycle, m, p.vc, tag_of(p.head), p.head.ttl, p.head.uncommitted,
             p.head.detour, p.head.hold);
  endtask

  task automatic expect_bind(int p, logic [VC_W-1:0] vc, port_e out_port, logic [VC_W-1:0] out_vc);
    int waited;
    bind_t b;
    waited = 0;
    while (bind_seen.size() == 0 && waited < WAIT_CYCLES) begin
      tick();
      waited++;
    end
    if (bind_seen.size() == 0) begin
      fail($sformatf("no bind of port %0d VC %0d", p, vc));
      return;
    end
    b = bind_seen.pop_front();
    if (b.port != p || b.vc != vc || b.out_port != out_port || b.out_vc != out_vc) begin
      fail($sformatf(
           "bind of port %0d VC %0d to %s VC %0d, expected port %0d VC %0d to %s VC %0d",
           b.port,
           b.vc,
           b.out_port.name(),
           b.out_vc,
           p,
           vc,
           out_port.name(),
           out_vc
           ));
    end else begin
      $display("  cycle %0d: bind port %0d VC %0d to %s VC %0d", cycle, p, vc, out_port.name(),
               out_vc);
    end
  endtask

  // Nothing more may leave on any port within a few cycles
  task automatic expect_quiet(int n = 20);
    tick(n);
    for (int m = 0; m < 4; m++) begin
      if (tx_seen[m].size() != 0) begin
        fail($sformatf(
             "unexpected %s on port %0d VC %0d", tx_seen[m][0].op.name(), m, tx_seen[m][0].vc));
        tx_seen[m].delete();
      end
      if (probe_seen[m].size() != 0) begin
        fail($sformatf("unexpected probe on port %0d VC %0d", m, probe_seen[m][0].vc));
        probe_seen[m].delete();
      end
    end
    if (bind_seen.size() != 0) begin
      fail($sformatf("unexpected bind of port %0d VC %0d", bind_seen[0].port, bind_seen[0].vc));
      bind_seen.delete();
    end
  endtask

  // Move a circuit's flits through the datapath: into input VC, out through output VC
  task automatic pass_packet(int in_port, logic [VC_W-1:0] in_vc, int out_port,
                             logic [VC_W-1:0] out_vc, int flits);
    for (int f = 0; f < flits; f++) begin
      front_valid[in_port][in_vc] = 1'b1;
      front_kind[in_port][in_vc]  = (f == flits - 1) ? FLIT_TAIL : (f == 0 ? FLIT_HEAD : FLIT_BODY);
      tick();
      read_valid[in_port] = 1'b1;
      read_vc[in_port] = in_vc;
      st_valid[out_port] = 1'b1;
      st_vc[out_port] = out_vc;
      st_tail[out_port] = f == flits - 1;
      credit_full[out_port][out_vc] = 1'b0;
      tick();
      read_valid[in_port] = 1'b0;
      st_valid[out_port] = 1'b0;
      st_tail[out_port] = 1'b0;
      front_valid[in_port][in_vc] = 1'b0;
    end
    tick(3);
    credit_full[out_port][out_vc] = 1'b1;
  endtask

  task automatic reset_dut(int k);
    rst_n = 1'b0;
    tile = at(1, 1);
    cfg = MESH_CFG_RESET;
    cfg.k_distance = 3'(k);
    probe_k = 3'(k);
    cfg.probe_ttl = 8'd20;
    cfg.backoff_limit = 8'd8;
    fault_map = '0;
    rx_msg = '0;
    arrive_valid = '0;
    arrive_vc = '0;
    arrive_head = '0;
    switch_front = '0;
    peek_grant = '0;
    peek_head_valid = '0;
    peek_head = '0;
    notice_sent = '0;
    credit_full = '1;
    front_valid = '0;
    front_kind = '{default: FLIT_BODY};
    read_valid = '0;
    read_vc = '0;
    st_valid = '0;
    st_vc = '0;
    st_tail = '0;
    for (int m = 0; m < 4; m++) begin
      tx_seen[m].delete();
      probe_seen[m].delete();
    end
    bind_seen.delete();
    rewinds = '{default: 0};
    discard_seen = '{default: 1'b0};
    sinks = '{default: 0};
    discards = '{default: 0};
    releases = '{default: 0};
    count_launched = 0;
    count_nack = 0;
    count_kill = 0;
    count_notice = 0;
    count_dropped = 0;
    clear_tags();
    tick(5);
    rst_n = 1'b1;
    tick(2);
  endtask

  // Answer one peek of a switch context with a head
  task automatic serve_peek(int p, head_t h);
    int waited;
    waited = 0;
    while (!peek_valid_seen[p] && waited < WAIT_CYCLES) begin
      tick();
      waited++;
    end
    if (!peek_valid_seen[p]) begin
      fail($sformatf("no peek on port %0d", p));
      return;
    end
    $display("  cycle %0d: peek of port %0d VC %0d", cycle, p, peek_vc_seen[p]);
    peek_grant[p] = 1'b1;
    tick();
    peek_grant[p] = 1'b0;
    peek_head_valid[p] = 1'b1;
    peek_head[p] = h;
    tick();
    peek_head_valid[p] = 1'b0;
  endtask

  // Answer the peek of one VC's switch context
  task automatic serve_peek_vc(int p, logic [VC_W-1:0] vc, head_t h);
    int waited;
    waited = 0;
    while (!peek_valid_seen[p] && waited < WAIT_CYCLES) begin
      tick();
      waited++;
    end
    if (peek_valid_seen[p] && peek_vc_seen[p] != vc) begin
      fail($sformatf("peek of port %0d VC %0d, expected VC %0d", p, peek_vc_seen[p], vc));
    end
    serve_peek(p, h);
  endtask

  function automatic head_t data_head(coord_t src, coord_t dst, logic mclass, logic [5:0] tag);
    head_t h;
    h = '0;
    h.ptype = PKT_DATA;
    h.msg = mclass ? MSG_READ_RESP : MSG_READ_REQ;
    h.mclass = mclass;
    h.ret.tag = tag;
    h.src = src;
    h.dst = dst;
    h.age = 4'd3;
    return h;
  endfunction

  `include "tb_lnc_probe_claim_tests.svh"
  `include "tb_lnc_probe_tests.svh"
  `include "tb_lnc_probe_pipe_tests.svh"
  `include "tb_lnc_probe_tag_tests.svh"

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "probe_k0";
    $display("tb_lnc_probe: running %s", test_name);
    run_test(test_name);
    tick(10);
    if (failures == 0) begin
      $display("PASS %s", test_name);
    end else begin
      $display("FAIL %s with %0d errors", test_name, failures);
    end
    $finish;
  end

endmodule
