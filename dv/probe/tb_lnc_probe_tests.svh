// Directed tests of the probe unit at tile (1,1)

// A probe crosses at K = 0: ACK(0) at once, bind on the next ACK(0)
task automatic test_probe_k0();
  circ_msg_t msg;
  head_t h;
  reset_dut(0);
  $display("step: probe enters on W toward (3,1)");
  send_probe(MW, R0, probe_head(at(0, 1), at(3, 1), 8'd20, 4'd6, 3'd0, 1'b0, 6'd1, 4'd2));
  expect_msg(MW, CIRC_ACK, R0, 0, msg);
  expect_probe(ME, R0, h);
  if (h.ttl != 8'd19 || h.uncommitted != 3'd0 || h.detour != 4'd6) fail("probe fields at K = 0");
  expect_quiet(10);

  $display("step: hop E commits, data may enter");
  send_msg(ME, CIRC_ACK, R0, 8'd0);
  expect_bind(PORT_WEST, R0, PORT_EAST, R0);

  $display("step: COMPLETE passes back");
  send_msg(ME, CIRC_COMPLETE, R0);
  expect_msg(MW, CIRC_COMPLETE, R0, -1, msg);

  $display("step: packet passes, both ends are released");
  pass_packet(PORT_WEST, R0, PORT_EAST, R0, 3);
  tick(10);
  send_probe(MW, R0, probe_head(at(0, 1), at(3, 1), 8'd20, 4'd6, 3'd0, 1'b0, 6'd2, 4'd2));
  expect_msg(MW, CIRC_ACK, R0, 0, msg);
  expect_probe(ME, R0, h);
  expect_quiet(10);
endtask

// A probe crosses at K = 2: ACKs pass back, the hop commits on ACK(0)
task automatic test_probe_k2();
  circ_msg_t msg;
  head_t h;
  reset_dut(2);
  $display("step: probe with u = 0 needs no ACK");
  send_probe(MW, R0, probe_head(at(0, 1), at(3, 1), 8'd20, 4'd6, 3'd0, 1'b0, 6'd1, 4'd2));
  expect_probe(ME, R0, h);
  if (h.uncommitted != 3'd1) fail("u carried forward");
  expect_quiet(10);

  $display("step: ACK(1) lowers u and passes back as ACK(0)");
  send_msg(ME, CIRC_ACK, R0, 8'd1);
  expect_msg(MW, CIRC_ACK, R0, 0, msg);
  expect_quiet(10);

  $display("step: ACK(0) commits the output hop");
  send_msg(ME, CIRC_ACK, R0, 8'd0);
  expect_bind(PORT_WEST, R0, PORT_EAST, R0);

  $display("step: a probe with u = 2 commits hop m - K");
  send_probe(MW, R1, probe_head(at(0, 1), at(3, 1), 8'd20, 4'd6, 3'd2, 1'b0, 6'd2, 4'd2));
  expect_msg(MW, CIRC_ACK, R1, 2, msg);
  expect_probe(ME, R1, h);
  if (h.uncommitted != 3'd2) fail("u kept at K");

  $display("step: COMPLETE of the first circuit");
  send_msg(ME, CIRC_COMPLETE, R0);
  expect_msg(MW, CIRC_COMPLETE, R0, -1, msg);
  expect_quiet(10);

  $display("step: the output hop is freed before the input record");
  st_valid[PORT_EAST] = 1'b1;
  st_vc[PORT_EAST] = R0;
  st_tail[PORT_EAST] = 1'b1;
  tick();
  st_valid[PORT_EAST] = 1'b0;
  st_tail[PORT_EAST] = 1'b0;
  tick(10);
  if (dut.out[out_index(PORT_EAST, R0, 0)].valid) fail("output hop kept after its tail");
  front_valid[PORT_WEST][R0] = 1'b1;
  front_kind[PORT_WEST][R0] = FLIT_TAIL;
  tick();
  read_valid[PORT_WEST] = 1'b1;
  read_vc[PORT_WEST] = R0;
  tick();
  read_valid[PORT_WEST] = 1'b0;
  front_valid[PORT_WEST][R0] = 1'b0;
  tick(10);
  if (dut.rec[rec_index(MW, R0, 0)].valid) fail("input record kept after its tail");
  expect_quiet(10);
endtask

// NACKs make the record try its next candidate, then backtrack
task automatic test_probe_nack();
  circ_msg_t msg;
  head_t h;
  reset_dut(2);
  send_probe(MW, R0, probe_head(at(0, 1), at(3, 0), 8'd20, 4'd6, 3'd0, 1'b0, 6'd1, 4'd2));
  expect_probe(ME, R0, h);

  $display("step: E refuses, N is the other productive port");
  send_nack(ME, R0, 2'd1, 8'd17);
  expect_probe(MN, R0, h);
  if (h.ttl != 8'd16 || h.detour != 4'd6) fail("probe after NACK");

  $display("step: N refuses, S is a detour");
  send_nack(MN, R0, 2'd1, 8'd14);
  expect_probe(MS, R0, h);
  if (h.ttl != 8'd13 || h.detour != 4'd5) fail("detour probe");

  $display("step: S refuses, the record backtracks with NACK");
  send_nack(MS, R0, 2'd1, 8'd10);
  expect_msg(MW, CIRC_NACK, R0, 9, msg);
  if ({msg.cut, msg.cause.ttl} != 2'd0) fail("u carried by NACK");
  expect_quiet(10);
  if (count_nack != 1) fail("nack event");

  $display("step: the record is free for the next probe");
  send_probe(MW, R0, probe_head(at(0, 1), at(3, 0), 8'd20, 4'd6, 3'd0, 1'b0, 6'd2, 4'd2));
  expect_probe(ME, R0, h);
endtask

// Busy refusals set a claim that only the older packet passes
task automatic test_probe_busy_claim();
  circ_msg_t msg;
  head_t h;
  reset_dut(2);
  $display("step: three young circuits hold every class 0 recovery VC of E");
  send_probe(MN, R0, probe_head(at(1, 0), at(3, 1), 8'd20, 4'd0, 3'd0, 1'b0, 6'd11, 4'd1));
  expect_probe(ME, R0, h);
  send_probe(MS, R0, probe_head(at(1, 2), at(3, 1), 8'd20, 4'd0, 3'd0, 1'b0, 6'd12, 4'd1));
  expect_probe(ME, R1, h);
  send_probe(MW, R1, probe_head(at(0, 1), at(3, 1), 8'd20, 4'd0, 3'd0, 1'b0, 6'd13, 4'd1));
  expect_probe(ME, R2, h);

  $display("step: an older probe is refused busy and claims E");
  send_probe(MW, R0, probe_head(at(0, 1), at(3, 1), 8'd20, 4'd0, 3'd1, 1'b0, 6'd14, 4'd9));
  expect_msg(MW, CIRC_NACK, R0, 19, msg);
  if (!msg.cause.busy || {msg.cut, msg.cause.ttl} != 2'd1) fail("busy NACK");

  $display("step: the younger circuit on E backtracks, E stays tried");
  send_nack(ME, R0, 2'd1, 8'd17);
  expect_msg(MN, CIRC_NACK, R0, 16, msg);

  $display("step: a younger newcomer is refused as well");
  send_probe(MS, R1, probe_head(at(1, 2), at(3, 1), 8'd20, 4'd0, 3'd1, 1'b0, 6'd15, 4'd1));
  expect_msg(MS, CIRC_NACK, R1, 19, msg);
  if (!msg.cause.busy) fail("newcomer refusal is busy");

  $display("step: the claimant's retry takes the VC");
  send_probe(MW, R0, probe_head(at(0, 1), at(3, 1), 8'd20, 4'd0, 3'd1, 1'b1, 6'd14, 4'd9));
  expect_probe(ME, R0, h);
  if (!h.hold) fail("retry in hold mode");
  expect_quiet(10);
endtask

// COMPLETE fills the reroute cache, which orders the next probe
task automatic test_probe_complete_cache();
  circ_msg_t msg;
  head_t h;
  reset_dut(2);
  send_probe(MW, R0, probe_head(at(0, 1), at(3, 0), 8'd20, 4'd6, 3'd0, 1'b0, 6'd1, 4'd2));
  expect_probe(ME, R0, h);
  send_nack(ME, R0, 2'd1, 8'd17);
  expect_probe(MN, R0, h);

  $display("step: N commits and completes");
  send_msg(MN, CIRC_ACK, R0, 8'd0);
  expect_bind(PORT_WEST, R0, PORT_NORTH, R0);
  send_msg(MN, CIRC_COMPLETE, R0);
  expect_msg(MW, CIRC_COMPLETE, R0, -1, msg);

  $display("step: the next probe to (3,0) tries the cached port first");
  send_probe(MW, R1, probe_head(at(0, 1), at(3, 0), 8'd20, 4'd6, 3'd0, 1'b0, 6'd2, 4'd2));
  expect_probe(MN, R1, h);

  $display("step: the first packet passes and releases its hops");
  pass_packet(PORT_WEST, R0, PORT_NORTH, R0, 2);
  tick(10);
  send_probe(MW, R0, probe_head(at(0, 1), at(2, 0), 8'd20, 4'd6, 3'd0, 1'b0, 6'd3, 4'd2));
  expect_probe(ME, R0, h);

  $display("step: a fault map change flushes the cache");
  fault_map.neighbor_dead[2][3] = 1'b1;
  tick(2);
  send_probe(MW, R2, probe_head(at(0, 1), at(3, 0), 8'd20, 4'd6, 3'd0, 1'b0, 6'd4, 4'd2));
  expect_probe(ME, R1, h);
  expect_quiet(10);
endtask

// A switch router rewinds on KILL and retries in hold mode
task automatic test_probe_kill_retry();
  circ_msg_t msg;
  head_t h;
  probe_head_t first;
  logic [VC_W-1:0] retry_vc;
  reset_dut(2);
  fault_map.own_dead[ME] = 1'b1;
  tick(2);
  $display("step: a local head toward the dead port switches");
  switch_front[PORT_LOCAL][N0] = 1'b1;
  serve_peek(PORT_LOCAL, data_head(at(1, 1), at(3, 1), 1'b0, 6'd7));
  expect_probe(MN, R0, h);
  first = launch_of(h);
  if (h.hold || h.ttl != 8'd19 || h.detour != 4'd5 || first.switch_tile != at(1, 1)
      || first.switch_context != 5'd0 || first.k != 3'd2) begin
    fail("first probe");
  end
  if (count_launched != 1) fail("launched event");

  $display("step: the first hop commits, the head is bound with hold");
  send_msg(MN, CIRC_ACK, R0, 8'd0);
  expect_bind(PORT_LOCAL, N0, PORT_NORTH, R0);
  tick(1);
  if (!pin[PORT_LOCAL].hold[N0]) fail("hold with the bind");
  switch_front[PORT_LOCAL][N0] = 1'b0;

  $display("step: KILL not cut rewinds and sends ABORT");
  send_msg(MN, CIRC_KILL, R0, 8'(lnc_probe_pkg::KILL_STUCK));
  tick(8);
  if (rewinds[PORT_LOCAL][N0] != 1) fail("rewind");
  switch_front[PORT_LOCAL][N0] = 1'b1;
  expect_msg(MN, CIRC_ABORT, R0, -1, msg);

  $display("step: the retry runs in hold mode");
  expect_probe_any(MN, retry_vc, h);
  if (!h.hold || launch_of(h).launch_seq != first.launch_seq + 1'b1) fail("retry fields");
  if (retry_vc != R0 && retry_vc != R1) fail($sformatf("retry on VC %0d", retry_vc));
  expect_quiet(5);

  $display("step: COMPLETE binds the head without hold");
  send_msg(MN, CIRC_COMPLETE, retry_vc);
  expect_bind(PORT_LOCAL, N0, PORT_NORTH, retry_vc);
  if (pin[PORT_LOCAL].hold[N0]) fail("hold after COMPLETE");
  switch_front[PORT_LOCAL][N0] = 1'b0;
  expect_quiet(10);
endtask

// An unreachable destination ends in a notice for class 0 and a drop for class 1
task automatic test_probe_decerr();
  int waited;
  head_t h;
  reset_dut(2);
  cfg.detour_limit = 4'd0;
  fault_map.own_dead = 4'b0111;
  tick(2);
  $display("step: class 0 head from W finds no candidate, W is over the detour budget");
  switch_front[PORT_WEST][N0] = 1'b1;
  serve_peek(PORT_WEST, data_head(at(0, 1), at(3, 1), 1'b0, 6'd21));
  waited = 0;
  while (!pin[PORT_WEST].notice_valid && waited < WAIT_CYCLES) begin
    tick();
    waited++;
  end
  if (!pin[PORT_WEST].notice_valid) begin
    fail("no notice");
  end else begin
    $display("  cycle %0d: notice on VC %0d to %s", cycle, pin[PORT_WEST].notice_vc,
             pin[PORT_WEST].notice_port.name());
    if (pin[PORT_WEST].notice_port != PORT_WEST || pin[PORT_WEST].notice_vc != N0
        || pin[PORT_WEST].notice_head.dst != at(0, 1)
        || pin[PORT_WEST].notice_head.ret.tag != 6'd21
        || pin[PORT_WEST].notice_head.la_port != PORT_LOCAL
        || pin[PORT_WEST].notice_head.ptype != PKT_NOTICE) begin
      fail("notice fields");
    end
  end
  tick(3);
  notice_sent[PORT_WEST] = 1'b1;
  tick();
  notice_sent[PORT_WEST] = 1'b0;
  switch_front[PORT_WEST][N0] = 1'b0;
  tick(3);
  if (count_notice != 1 || count_launched != 0) fail("notice event");

  $display("step: class 1 head is dropped and counted");
  switch_front[PORT_WEST][N1_0] = 1'b1;
  serve_peek(PORT_WEST, data_head(at(0, 1), at(3, 1), 1'b1, 6'd22));
  tick(10);
  if (sinks[PORT_WEST][N1_0] != 1 || count_dropped != 1) fail("class 1 drop");
  switch_front[PORT_WEST][N1_0] = 1'b0;

  // A notice whose XY port is dead here is routed like any class 1 packet,
  // so it switches to a circuit of its own, and only a failed notice circuit
  // is dropped. Here N is dead and W is over the budget, so it fails.
  $display("step: class 0 head whose notice circuit finds no path is dropped");
  tick(10);
  switch_front[PORT_WEST][N0] = 1'b1;
  serve_peek(PORT_WEST, data_head(at(1, 0), at(3, 1), 1'b0, 6'd23));
  waited = 0;
  while (sinks[PORT_WEST][N0] == 0 && waited < WAIT_CYCLES) begin
    tick();
    waited++;
  end
  tick(2);
  $display("  cycle %0d: sink after %0d cycles", cycle, waited);
  if (sinks[PORT_WEST][N0] != 1 || count_dropped != 2 || pin[PORT_WEST].notice_valid) begin
    fail($sformatf("drop of a notice without a path: %0d sinks, %0d drops, notice %0d",
                   sinks[PORT_WEST][N0], count_dropped, pin[PORT_WEST].notice_valid));
  end
  switch_front[PORT_WEST][N0] = 1'b0;
  expect_quiet(10);

  $display("step: class 0 head whose notice port is dead sends its notice by a circuit");
  fault_map.own_dead = 4'b1010;
  tick(2);
  switch_front[PORT_SOUTH][N0] = 1'b1;
  serve_peek(PORT_SOUTH, data_head(at(0, 0), at(3, 1), 1'b0, 6'd24));
  expect_probe(MN, R1_0, h);
  if (h.age != 4'hF) fail($sformatf("notice circuit with age %0d", h.age));
  send_msg(MN, CIRC_ACK, R1_0, 8'd0);
  send_msg(MN, CIRC_COMPLETE, R1_0);
  expect_bind(PORT_SOUTH, N0, PORT_NORTH, R1_0);
  waited = 0;
  while (!pin[PORT_SOUTH].notice_valid && waited < WAIT_CYCLES) begin
    tick();
    waited++;
  end
  if (!pin[PORT_SOUTH].notice_valid || pin[PORT_SOUTH].notice_vc != N0
      || pin[PORT_SOUTH].notice_head.dst != at(0, 0)
      || pin[PORT_SOUTH].notice_head.src != at(3, 1)
      || pin[PORT_SOUTH].notice_head.ret.tag != 6'd24
      || pin[PORT_SOUTH].notice_head.ptype != PKT_NOTICE || pin[PORT_SOUTH].hold[N0]) begin
    fail("notice on the circuit");
  end
  switch_front[PORT_SOUTH][N0] = 1'b0;
  tick(2);
  notice_sent[PORT_SOUTH] = 1'b1;
  tick();
  notice_sent[PORT_SOUTH] = 1'b0;
  tick(3);
  if (pin[PORT_SOUTH].notice_valid || count_dropped != 2) fail("notice circuit end");
  expect_quiet(10);
endtask

// A dead output under an uncommitted hop is searched around
task automatic test_probe_dead_uncommitted();
  head_t h;
  reset_dut(2);
  send_probe(MW, R0, probe_head(at(0, 1), at(3, 1), 8'd20, 4'd6, 3'd0, 1'b0, 6'd1, 4'd2));
  expect_probe(ME, R0, h);
  $display("step: link E dies under the uncommitted hop");
  fault_map.own_dead[ME] = 1'b1;
  expect_probe(MN, R0, h);
  if (h.ttl != 8'd18 || h.detour != 4'd5) fail("probe after NACK(dead)");
  expect_quiet(10);
endtask

// A dead output under a committed hop sends KILL, marked cut after a flit
task automatic test_probe_dead_committed();
  circ_msg_t msg;
  head_t h;
  int waited;
  reset_dut(0);
  send_probe(MW, R0, probe_head(at(0, 1), at(3, 1), 8'd20, 4'd6, 3'd0, 1'b0, 6'd1, 4'd2));
  expect_msg(MW, CIRC_ACK, R0, 0, msg);
  expect_probe(ME, R0, h);
  send_msg(ME, CIRC_ACK, R0, 8'd0);
  expect_bind(PORT_WEST, R0, PORT_EAST, R0);

  $display("step: the head flit crosses, then link E dies");
  st_valid[PORT_EAST] = 1'b1;
  st_vc[PORT_EAST] = R0;
  tick();
  st_valid[PORT_EAST] = 1'b0;
  fault_map.own_dead[ME] = 1'b1;
  expect_msg(MW, CIRC_KILL, R0, int'(lnc_probe_pkg::KILL_DEAD), msg);
  if (!msg.cut || !msg.cause.dead) fail("KILL marked cut and dead");
  tick(2);
  if (!pin[PORT_WEST].discard[R0]) fail("discard of the killed record");

  $display("step: ABORT frees the record once its VC is empty");
  send_msg(MW, CIRC_ABORT, R0);
  waited = 0;
  while (pin[PORT_WEST].discard[R0] && waited < 20) begin
    tick();
    waited++;
  end
  if (pin[PORT_WEST].discard[R0]) fail("discard stays after ABORT");
  expect_quiet(10);

  $display("step: an uncommitted hop on another dead port at K = 0 backtracks");
  send_probe(MW, R1, probe_head(at(0, 1), at(1, 0), 8'd20, 4'd0, 3'd0, 1'b0, 6'd2, 4'd2));
  expect_msg(MW, CIRC_ACK, R1, 0, msg);
  expect_probe(MN, R0, h);
  fault_map.own_dead[MN] = 1'b1;
  expect_msg(MW, CIRC_KILL, R1, int'(lnc_probe_pkg::KILL_STUCK), msg);
  if (!msg.cause.dead || msg.cut) fail("stuck KILL after NACK(dead)");
  expect_quiet(10);
endtask


// A switch router releases its held copies on COMPLETE
task automatic test_probe_switch_complete();
  circ_msg_t msg;
  head_t h;
  reset_dut(2);
  fault_map.own_dead[ME] = 1'b1;
  tick(2);
  switch_front[PORT_LOCAL][N0] = 1'b1;
  serve_peek(PORT_LOCAL, data_head(at(1, 1), at(3, 1), 1'b0, 6'd7));
  expect_probe(MN, R0, h);
  send_msg(MN, CIRC_ACK, R0, 8'd0);
  expect_bind(PORT_LOCAL, N0, PORT_NORTH, R0);
  tick(1);
  if (!pin[PORT_LOCAL].hold[N0]) fail("hold with the bind");
  switch_front[PORT_LOCAL][N0] = 1'b0;

  $display("step: COMPLETE releases the held copies");
  send_msg(MN, CIRC_COMPLETE, R0);
  tick(8);
  if (releases[PORT_LOCAL][N0] != 1 || pin[PORT_LOCAL].hold[N0]) fail("release on COMPLETE");

  $display("step: the tail leaves and the hop is freed");
  st_valid[PORT_NORTH] = 1'b1;
  st_vc[PORT_NORTH] = R0;
  st_tail[PORT_NORTH] = 1'b1;
  tick();
  st_valid[PORT_NORTH] = 1'b0;
  st_tail[PORT_NORTH] = 1'b0;
  tick(10);
  if (dut.out[out_index(PORT_NORTH, R0, 0)].valid) fail("hop N still held");

  $display("step: the freed hop serves the next switch");
  switch_front[PORT_LOCAL][N0] = 1'b1;
  serve_peek(PORT_LOCAL, data_head(at(1, 1), at(3, 1), 1'b0, 6'd8));
  expect_probe(MN, R0, h);
  switch_front[PORT_LOCAL][N0] = 1'b0;
  expect_quiet(10);
endtask

// A KILL marked cut drops the rest of the packet without a notice
task automatic test_probe_kill_cut();
  circ_msg_t msg;
  head_t h;
  cause_t cause;
  int waited;
  reset_dut(0);
  fault_map.own_dead[ME] = 1'b1;
  tick(2);
  switch_front[PORT_LOCAL][N0] = 1'b1;
  serve_peek(PORT_LOCAL, data_head(at(1, 1), at(3, 1), 1'b0, 6'd7));
  expect_probe(MN, R0, h);
  send_msg(MN, CIRC_ACK, R0, 8'd0);
  expect_bind(PORT_LOCAL, N0, PORT_NORTH, R0);
  switch_front[PORT_LOCAL][N0] = 1'b0;

  $display("step: KILL marked cut rewinds, then sinks the packet");
  cause = '0;
  cause.dead = 1'b1;
  send_msg(MN, CIRC_KILL, R0, 8'(lnc_probe_pkg::KILL_DEAD), cause, 1'b1);
  tick(8);
  if (rewinds[PORT_LOCAL][N0] != 1) fail("rewind before the sink");
  switch_front[PORT_LOCAL][N0] = 1'b1;
  waited = 0;
  while (sinks[PORT_LOCAL][N0] == 0 && waited < 40) begin
    tick();
    waited++;
  end
  if (sinks[PORT_LOCAL][N0] != 1) fail("sink after cut");
  if (pin[PORT_LOCAL].hold[N0]) fail("hold during the sink");
  switch_front[PORT_LOCAL][N0] = 1'b0;
  expect_msg(MN, CIRC_ABORT, R0, -1, msg);
  if (count_notice != 0 || pin[PORT_LOCAL].notice_valid) fail("notice after cut");
  expect_quiet(10);
endtask

// Busy refusals at the switch router's own ports retry with a doubling backoff
task automatic test_probe_busy_retry();
  circ_msg_t msg_unused;
  head_t h;
  logic [11:0] first_seq;
  int first_retry;
  int second_retry;
  int waited;
  reset_dut(2);
  fault_map.own_dead[ME] = 1'b1;
  fault_map.own_dead[MS] = 1'b1;
  credit_full[PORT_WEST][R0] = 1'b0;
  credit_full[PORT_WEST][R1] = 1'b0;
  credit_full[PORT_WEST][R2] = 1'b0;
  tick(2);
  $display("step: younger circuits hold every class 0 recovery VC of N");
  send_probe(MW, R0, probe_head(at(0, 1), at(1, 0), 8'd20, 4'd0, 3'd0, 1'b0, 6'd31, 4'd1));
  expect_probe(MN, R0, h);
  send_probe(MW, R1, probe_head(at(0, 1), at(1, 0), 8'd20, 4'd0, 3'd0, 1'b0, 6'd32, 4'd1));
  expect_probe(MN, R1, h);
  send_probe(MW, R2, probe_head(at(0, 1), at(1, 0), 8'd20, 4'd0, 3'd0, 1'b0, 6'd33, 4'd1));
  expect_probe(MN, R2, h);

  $display("step: the switch attempt meets only busy ports");
  switch_front[PORT_LOCAL][N0] = 1'b1;
  serve_peek(PORT_LOCAL, data_head(at(1, 1), at(3, 1), 1'b0, 6'd7));
  waited = 0;
  first_seq = dut.context_seq[0][0];
  while (dut.context_seq[0][0] == first_seq && waited < 100) begin
    tick();
    waited++;
  end
  first_retry = cycle;
  waited = 0;
  while (dut.context_seq[0][0] == first_seq + 1'b1 && waited < 4000) begin
    tick();
    waited++;
  end
  second_retry = cycle;
  $display("  retries at cycles %0d and %0d", first_retry, second_retry);
  if (second_retry - first_retry > 4 * 8 + 16) begin
    fail("second backoff above 4 BACKOFF_LIMIT");
  end
  if (!dut.claim[PORT_NORTH][0].valid) fail("claim lapsed between the retries");
  if (count_launched != 0 || count_notice != 0) fail("no probe and no DECERR while busy");

  $display("step: a VC of N frees and the claimant takes it");
  send_nack(MN, R0, 2'd1, 8'd17);
  expect_msg(MW, CIRC_NACK, R0, 16, msg_unused);
  waited = 0;
  while (probe_seen[MN].size() == 0 && waited < 6000) begin
    tick();
    waited++;
  end
  expect_probe(MN, R0, h);
  if (!h.hold || launch_of(h).launch_seq - first_seq < 12'd2) fail("retry fields");
  switch_front[PORT_LOCAL][N0] = 1'b0;
endtask

// The destination reserves a local recovery VC and completes at once
task automatic test_probe_destination();
  circ_msg_t msg;
  reset_dut(2);
  $display("step: a probe for this tile takes local recovery VC 2");
  send_probe(MW, R0, probe_head(at(0, 1), at(1, 1), 8'd20, 4'd6, 3'd2, 1'b0, 6'd1, 4'd2));
  expect_msg(MW, CIRC_ACK, R0, 2, msg);
  expect_msg(MW, CIRC_COMPLETE, R0, -1, msg);
  expect_bind(PORT_WEST, R0, PORT_LOCAL, R0);

  $display("step: two more circuits take the other local VCs");
  send_probe(MN, R0, probe_head(at(1, 0), at(1, 1), 8'd20, 4'd6, 3'd0, 1'b0, 6'd2, 4'd2));
  expect_msg(MN, CIRC_COMPLETE, R0, -1, msg);
  expect_bind(PORT_NORTH, R0, PORT_LOCAL, R1);
  send_probe(MS, R0, probe_head(at(1, 2), at(1, 1), 8'd20, 4'd6, 3'd0, 1'b0, 6'd3, 4'd2));
  expect_msg(MS, CIRC_COMPLETE, R0, -1, msg);
  expect_bind(PORT_SOUTH, R0, PORT_LOCAL, R2);

  $display("step: a fourth is refused busy");
  send_probe(ME, R0, probe_head(at(2, 1), at(1, 1), 8'd20, 4'd6, 3'd1, 1'b0, 6'd4, 4'd2));
  expect_msg(ME, CIRC_NACK, R0, 19, msg);
  if (!msg.cause.busy) fail("busy at the destination");

  $display("step: the first packet leaves into the NI and frees its VC");
  pass_packet(PORT_WEST, R0, PORT_LOCAL, R0, 2);
  tick(10);
  send_probe(ME, R0, probe_head(at(2, 1), at(1, 1), 8'd20, 4'd6, 3'd1, 1'b1, 6'd4, 4'd2));
  expect_msg(ME, CIRC_COMPLETE, R0, -1, msg);
  expect_bind(PORT_EAST, R0, PORT_LOCAL, R0);
  expect_quiet(10);
endtask

// The input link dies under open records
task automatic test_probe_input_dead();
  circ_msg_t msg;
  head_t h;
  int waited;
  reset_dut(2);
  send_probe(MW, R0, probe_head(at(0, 1), at(3, 1), 8'd20, 4'd6, 3'd0, 1'b0, 6'd1, 4'd2));
  expect_probe(ME, R0, h);
  $display("step: link W dies before any flit, COMPLETE then sends ABORT forward");
  fault_map.own_dead[MW] = 1'b1;
  tick(6);
  send_msg(ME, CIRC_ACK, R0, 8'd1);
  send_msg(ME, CIRC_COMPLETE, R0);
  expect_msg(ME, CIRC_ABORT, R0, -1, msg);
  tick(10);
  if (tx_seen[MW].size() != 0) fail("message toward the dead link");
  tx_seen[MW].delete();
  if (dut.rec[rec_index(MW, R0, 0)].valid || dut.out[out_index(PORT_EAST, R0, 0)].valid) begin
    fail("record kept");
  end
  expect_quiet(10);

  $display("step: a circuit with a flit in its VC absorbs COMPLETE and waits for the tail");
  send_probe(MN, R0, probe_head(at(1, 0), at(3, 1), 8'd20, 4'd6, 3'd0, 1'b0, 6'd2, 4'd2));
  expect_probe(ME, R0, h);
  send_msg(ME, CIRC_ACK, R0, 8'd0);
  expect_bind(PORT_NORTH, R0, PORT_EAST, R0);
  front_valid[PORT_NORTH][R0] = 1'b1;
  front_kind[PORT_NORTH][R0] = FLIT_HEAD;
  tick(3);
  fault_map.own_dead[MN] = 1'b1;
  tick(6);
  send_msg(ME, CIRC_COMPLETE, R0);
  tick(10);
  if (!dut.rec[rec_index(MN, R0, 0)].valid) fail("record freed before its tail");
  if (tx_seen[MN].size() != 0 || tx_seen[ME].size() != 0) fail("COMPLETE not absorbed");
  pass_packet(PORT_NORTH, R0, PORT_EAST, R0, 2);
  tick(10);
  if (dut.rec[rec_index(MN, R0, 0)].valid) fail("record kept after the poisoned tail");
  expect_quiet(10);
endtask

// Two circuits compete for output VCs in back-to-back pipeline steps
task automatic test_probe_pipe_race(bit ack_first);
  circ_msg_t msg;
  head_t h0;
  head_t h1;
  reset_dut(1);
  for (int p = 0; p < 5; p++) begin
    credit_full[p][R1] = 1'b0;
    credit_full[p][R2] = 1'b0;
  end
  $display("step: circuit 1 enters on S and takes N");
  send_probe(MS, R0, probe_head(at(1, 2), at(1, 0), 8'd20, 4'd6, 3'd0, 1'b0, 6'd1, 4'd2));
  expect_probe(MN, R0, h1);
  if (ack_first) begin
    offer_msg(MN, msg_in(MN, CIRC_ACK, R0, 8'd1));
    tick();
  end
  $display("step: N answers while circuit 0 enters on W");
  offer_msg(MN, msg_in(MN, CIRC_NACK, R0, 8'd17, '{default: 1'b0, ttl: !ack_first}));
  offer_probe(MW, R0, probe_head(at(0, 1), at(3, 1), 8'd20, 4'd6, 3'd0, 1'b0, 6'd2, 4'd9));
  tick();
  rx_msg[MN] = '0;
  arrive_valid[PORT_WEST] = 1'b0;
  tick(20);
  $display("  probes on N %0d, E %0d, W %0d", probe_seen[MN].size(), probe_seen[ME].size(),
           probe_seen[MW].size());
  if (probe_seen[ME].size() > 1 || probe_seen[MN].size() > 1 || probe_seen[MW].size() > 1) begin
    fail("one output VC taken twice");
  end
  for (int m = 0; m < 4; m++) begin
    probe_seen[m].delete();
    tx_seen[m].delete();
  end
endtask

// A hold-mode attempt that spends its TTL with no busy refusal ends in DECERR
task automatic test_probe_ttl_hold();
  circ_msg_t msg;
  head_t h;
  probe_head_t first;
  cause_t cause;
  logic [VC_W-1:0] vc;
  int waited;
  reset_dut(2);
  fault_map.own_dead[ME] = 1'b1;
  tick(2);
  switch_front[PORT_WEST][N0] = 1'b1;
  serve_peek(PORT_WEST, data_head(at(0, 1), at(3, 1), 1'b0, 6'd9));
  expect_probe(MN, R0, h);
  first = launch_of(h);

  $display("step: a stuck KILL before any commit retries without a rewind");
  send_msg(MN, CIRC_KILL, R0, 8'(lnc_probe_pkg::KILL_STUCK));
  expect_msg(MN, CIRC_ABORT, R0, -1, msg);
  expect_probe_any(MN, vc, h);
  if (!h.hold || launch_of(h).launch_seq != first.launch_seq + 1'b1
      || rewinds[PORT_WEST][N0] != 0) begin
    fail("hold retry");
  end

  $display("step: the hold-mode attempt runs out of TTL");
  cause = '0;
  cause.ttl = 1'b1;
  send_msg(MN, CIRC_KILL, vc, 8'(lnc_probe_pkg::KILL_TTL), cause);
  expect_msg(MN, CIRC_ABORT, vc, -1, msg);
  waited = 0;
  while (!pin[PORT_WEST].notice_valid && waited < WAIT_CYCLES) begin
    tick();
    waited++;
  end
  if (!pin[PORT_WEST].notice_valid) fail("no notice after the TTL in hold mode");
  notice_sent[PORT_WEST] = 1'b1;
  tick();
  notice_sent[PORT_WEST] = 1'b0;
  switch_front[PORT_WEST][N0] = 1'b0;
  tick(3);
  if (count_notice != 1) fail("notice event");

  $display("step: the same end after a busy refusal retries instead");
  tick(10);
  switch_front[PORT_WEST][N0] = 1'b1;
  serve_peek(PORT_WEST, data_head(at(0, 1), at(3, 1), 1'b0, 6'd10));
  expect_probe_any(MN, vc, h);
  first = launch_of(h);
  send_msg(MN, CIRC_KILL, vc, 8'(lnc_probe_pkg::KILL_STUCK));
  expect_msg(MN, CIRC_ABORT, vc, -1, msg);
  expect_probe_any(MN, vc, h);
  cause.busy = 1'b1;
  send_msg(MN, CIRC_KILL, vc, 8'(lnc_probe_pkg::KILL_TTL), cause);
  expect_msg(MN, CIRC_ABORT, vc, -1, msg);
  waited = 0;
  while (probe_seen[MN].size() == 0 && waited < 2000) begin
    tick();
    waited++;
  end
  expect_probe_any(MN, vc, h);
  if (launch_of(h).launch_seq != first.launch_seq + 2'd2 || count_notice != 1) begin
    fail("retry after a busy TTL end");
  end
  switch_front[PORT_WEST][N0] = 1'b0;
endtask

// A switch router may send the probe back out of the packet's input port
task automatic test_probe_turn_back();
  head_t h;
  reset_dut(2);
  fault_map.own_dead = 4'b0111;
  tick(2);
  switch_front[PORT_WEST][N0] = 1'b1;
  serve_peek(PORT_WEST, data_head(at(0, 1), at(3, 1), 1'b0, 6'd5));
  expect_probe(MW, R0, h);
  if (h.detour != 4'd5 || h.hold) fail("probe back out of the input port");
  switch_front[PORT_WEST][N0] = 1'b0;
  expect_quiet(10);
endtask

// Two normal VCs of one port and class set up their circuits at once
task automatic test_probe_parallel();
  head_t h;
  head_t h_other;
  localparam logic [VC_W-1:0] N1 = 4'd1;
  reset_dut(0);
  fault_map.own_dead[ME] = 1'b1;
  tick(2);
  $display("step: both class 0 VCs of the local port hold a head toward the dead port");
  switch_front[PORT_LOCAL][N0] = 1'b1;
  switch_front[PORT_LOCAL][N1] = 1'b1;
  serve_peek_vc(PORT_LOCAL, N0, data_head(at(1, 1), at(3, 1), 1'b0, 6'd7));
  serve_peek_vc(PORT_LOCAL, N1, data_head(at(1, 1), at(3, 1), 1'b0, 6'd8));
  expect_probe(MN, R0, h);
  expect_probe(MN, R1, h_other);
  if (launch_of(h).switch_context != 5'd0 || launch_of(h_other).switch_context != 5'd1
      || launch_of(h).switch_tile != at(1, 1) || launch_of(h_other).switch_tile != at(1, 1)) begin
    fail("probe owners");
  end
  if (count_launched != 2) fail($sformatf("%0d launches before any answer", count_launched));

  $display("step: both first hops commit and both VCs are bound");
  send_msg(MN, CIRC_ACK, R1, 8'd0);
  expect_bind(PORT_LOCAL, N1, PORT_NORTH, R1);
  send_msg(MN, CIRC_ACK, R0, 8'd0);
  expect_bind(PORT_LOCAL, N0, PORT_NORTH, R0);
  tick(1);
  if (!pin[PORT_LOCAL].hold[N0] || !pin[PORT_LOCAL].hold[N1]) fail("hold on both VCs");
  switch_front[PORT_LOCAL][N0] = 1'b0;
  switch_front[PORT_LOCAL][N1] = 1'b0;

  $display("step: each COMPLETE releases only its own VC");
  send_msg(MN, CIRC_COMPLETE, R1);
  tick(8);
  if (releases[PORT_LOCAL][N1] != 1 || releases[PORT_LOCAL][N0] != 0) fail("release of VC 1");
  if (!pin[PORT_LOCAL].hold[N0] || pin[PORT_LOCAL].hold[N1]) fail("hold after one COMPLETE");
  send_msg(MN, CIRC_COMPLETE, R0);
  tick(8);
  if (releases[PORT_LOCAL][N0] != 1 || pin[PORT_LOCAL].hold[N0]) fail("release of VC 0");
  expect_quiet(10);
endtask

// A context takes the next head of its VC while another circuit of the port is open
task automatic test_probe_handover();
  head_t h;
  probe_head_t first;
  localparam logic [VC_W-1:0] N1 = 4'd1;
  reset_dut(0);
  fault_map.own_dead[ME] = 1'b1;
  tick(2);
  $display("step: VC 1 opens a circuit and keeps it open");
  switch_front[PORT_LOCAL][N1] = 1'b1;
  serve_peek_vc(PORT_LOCAL, N1, data_head(at(1, 1), at(3, 1), 1'b0, 6'd9));
  expect_probe(MN, R0, h);
  send_msg(MN, CIRC_ACK, R0, 8'd0);
  expect_bind(PORT_LOCAL, N1, PORT_NORTH, R0);
  switch_front[PORT_LOCAL][N1] = 1'b0;

  $display("step: VC 0 completes a circuit over the next recovery VC");
  switch_front[PORT_LOCAL][N0] = 1'b1;
  serve_peek_vc(PORT_LOCAL, N0, data_head(at(1, 1), at(3, 1), 1'b0, 6'd10));
  expect_probe(MN, R1, h);
  first = launch_of(h);
  send_msg(MN, CIRC_ACK, R1, 8'd0);
  expect_bind(PORT_LOCAL, N0, PORT_NORTH, R1);
  switch_front[PORT_LOCAL][N0] = 1'b0;
  send_msg(MN, CIRC_COMPLETE, R1);
  tick(8);
  if (releases[PORT_LOCAL][N0] != 1) fail("release of VC 0");

  $display("step: the next head of VC 0 launches while VC 1 still waits for COMPLETE");
  switch_front[PORT_LOCAL][N0] = 1'b1;
  serve_peek_vc(PORT_LOCAL, N0, data_head(at(1, 1), at(3, 1), 1'b0, 6'd11));
  expect_probe(MN, R2, h);
  if (launch_of(h).switch_context != 5'd0 || launch_of(h).launch_seq == first.launch_seq
      || h.hold) begin
    fail("probe of the next head");
  end
  if (!pin[PORT_LOCAL].hold[N1]) fail("VC 1 lost its hold");
  send_msg(MN, CIRC_ACK, R2, 8'd0);
  expect_bind(PORT_LOCAL, N0, PORT_NORTH, R2);
  switch_front[PORT_LOCAL][N0] = 1'b0;
  send_msg(MN, CIRC_COMPLETE, R2);
  send_msg(MN, CIRC_COMPLETE, R0);
  tick(8);
  if (releases[PORT_LOCAL][N0] != 2 || releases[PORT_LOCAL][N1] != 1) fail("releases");
  if (count_launched != 3) fail($sformatf("%0d launches", count_launched));
  expect_quiet(10);
endtask

// A launch refused only by this router's own circuits waits instead of failing
task automatic test_probe_wait();
  head_t h;
  localparam logic [VC_W-1:0] N1 = 4'd1;
  reset_dut(0);
  fault_map.own_dead = 4'b0111;
  tick(2);
  $display("step: three circuits take every class 0 recovery VC of the west output");
  switch_front[PORT_LOCAL][N0] = 1'b1;
  switch_front[PORT_LOCAL][N1] = 1'b1;
  serve_peek_vc(PORT_LOCAL, N0, data_head(at(1, 1), at(3, 1), 1'b0, 6'd1));
  serve_peek_vc(PORT_LOCAL, N1, data_head(at(1, 1), at(3, 1), 1'b0, 6'd2));
  expect_probe(MW, R0, h);
  expect_probe(MW, R1, h);
  switch_front[PORT_WEST][N0] = 1'b1;
  serve_peek_vc(PORT_WEST, N0, data_head(at(0, 1), at(3, 1), 1'b0, 6'd3));
  expect_probe(MW, R2, h);

  $display("step: a fourth head waits without a probe, a claim or a failure");
  switch_front[PORT_WEST][N1] = 1'b1;
  serve_peek_vc(PORT_WEST, N1, data_head(at(0, 1), at(3, 1), 1'b0, 6'd4));
  expect_quiet(20);
  if (count_launched != 3) fail($sformatf("%0d launches", count_launched));
  if (dut.g_switch[PORT_WEST].u_switch.g_context[1].u_context.state != lnc_probe_pkg::CTX_WAIT) begin
    fail("fourth context not waiting");
  end
  if (dut.claim[PORT_WEST][0].valid && dut.claim[PORT_WEST][0].owner.switch_context != 5'd17)
  begin
    fail("claim of another packet");
  end

  $display("step: the first circuit ends and the waiting head takes its VC");
  send_msg(MW, CIRC_ACK, R0, 8'd0);
  expect_bind(PORT_LOCAL, N0, PORT_WEST, R0);
  switch_front[PORT_LOCAL][N0] = 1'b0;
  send_msg(MW, CIRC_COMPLETE, R0);
  st_valid[PORT_WEST] = 1'b1;
  st_vc[PORT_WEST] = R0;
  st_tail[PORT_WEST] = 1'b1;
  tick();
  st_valid[PORT_WEST] = 1'b0;
  st_tail[PORT_WEST] = 1'b0;
  expect_probe(MW, R0, h);
  if (launch_of(h).switch_context != 5'd17 || launch_of(h).launch_seq != 12'd1 || h.hold
      || h.busy) begin
    fail("probe of the waiting head");
  end
  if (count_launched != 4) fail($sformatf("%0d launches", count_launched));
  switch_front[PORT_WEST][N1] = 1'b0;
endtask

// Two packets of one switch router share a port, and a loop of one launch is refused
task automatic test_probe_identity();
  circ_msg_t msg;
  head_t h;
  reset_dut(2);
  $display("step: two contexts of switch router (0,1) take VCs of E for equal packets");
  send_probe(MW, R0, probe_launch(at(0, 1), 5'd0, 12'd5, at(3, 1), 8'd20, 4'd0, 3'd0, 1'b0, 4'd2,
                                  3'd2));
  expect_probe(ME, R0, h);
  send_probe(MW, R1, probe_launch(at(0, 1), 5'd1, 12'd5, at(3, 1), 8'd20, 4'd0, 3'd0, 1'b0, 4'd2,
                                  3'd2));
  expect_probe(ME, R1, h);
  if (launch_of(h).switch_context != 5'd1 || launch_of(h).launch_seq != 12'd5) fail("launch tag");
  expect_quiet(10);

  $display("step: the first launch comes back from N and is refused as a loop");
  send_probe(MN, R0, probe_launch(at(0, 1), 5'd0, 12'd5, at(3, 1), 8'd15, 4'd0, 3'd1, 1'b0, 4'd2,
                                  3'd2));
  expect_msg(MN, CIRC_NACK, R0, 14, msg);
  if (!msg.cause.dead || msg.cause.busy) fail("loop refusal is dead, not busy");
  expect_quiet(10);

  $display("step: the next launch of the first context finds its old hop busy, not a loop");
  send_probe(MN, R0, probe_launch(at(0, 1), 5'd0, 12'd6, at(3, 1), 8'd15, 4'd0, 3'd1, 1'b1, 4'd2,
                                  3'd2));
  expect_probe(ME, R2, h);
  if (launch_of(h).launch_seq != 12'd6 || !h.hold) fail("next launch");

  $display("step: with every VC of E held, a further launch is refused busy and claims E");
  send_probe(MS, R0, probe_launch(at(0, 1), 5'd0, 12'd7, at(3, 1), 8'd15, 4'd0, 3'd1, 1'b1, 4'd2,
                                  3'd2));
  expect_msg(MS, CIRC_NACK, R0, 14, msg);
  if (!msg.cause.busy || msg.cause.dead) fail("refusal by other launches is busy");
  if (!dut.claim[PORT_EAST][0].valid || dut.claim[PORT_EAST][0].owner.switch_context != 5'd0) begin
    fail("claim of E");
  end

  $display("step: both packets of equal identity complete");
  send_msg(ME, CIRC_COMPLETE, R1);
  expect_msg(MW, CIRC_COMPLETE, R1, -1, msg);
  expect_bind(PORT_WEST, R1, PORT_EAST, R1);
  send_msg(ME, CIRC_COMPLETE, R0);
  expect_msg(MW, CIRC_COMPLETE, R0, -1, msg);
  expect_bind(PORT_WEST, R0, PORT_EAST, R0);
  expect_quiet(10);
endtask

// Every hop follows the K carried by the probe, not the K of its own tile
task automatic test_probe_k_carried();
  circ_msg_t msg;
  head_t h;
  logic [VC_W-1:0] vc;
  reset_dut(0);
  $display("step: a K = 2 probe with u = 0 crosses a K = 0 tile without an ACK");
  send_probe(MW, R0, probe_launch(at(0, 1), 5'd0, 12'd1, at(3, 1), 8'd20, 4'd6, 3'd0, 1'b0, 4'd2,
                                  3'd2));
  expect_probe(ME, R0, h);
  if (h.uncommitted != 3'd1 || launch_of(h).k != 3'd2) fail("u and K carried forward");
  expect_quiet(10);

  $display("step: a K = 2 probe with u = 2 commits hop m - 2");
  send_probe(MW, R1, probe_launch(at(0, 1), 5'd1, 12'd1, at(3, 1), 8'd20, 4'd6, 3'd2, 1'b0, 4'd2,
                                  3'd2));
  expect_msg(MW, CIRC_ACK, R1, 2, msg);
  expect_probe(ME, R1, h);
  if (h.uncommitted != 3'd2) fail("u kept at the probe's K");

  $display("step: a K = 4 probe with u = 3 needs no ACK");
  send_probe(MW, R2, probe_launch(at(0, 1), 5'd2, 12'd1, at(3, 1), 8'd20, 4'd6, 3'd3, 1'b0, 4'd2,
                                  3'd4));
  expect_probe(ME, R2, h);
  if (h.uncommitted != 3'd4 || launch_of(h).k != 3'd4) fail("u and K of the K = 4 probe");
  expect_quiet(10);

  $display("step: ACK(1) of the K = 2 circuit passes back as ACK(0), then ACK(0) commits");
  send_msg(ME, CIRC_ACK, R0, 8'd1);
  expect_msg(MW, CIRC_ACK, R0, 0, msg);
  send_msg(ME, CIRC_ACK, R0, 8'd0);
  expect_bind(PORT_WEST, R0, PORT_EAST, R0);
  send_msg(ME, CIRC_ACK, R2, 8'd3);
  expect_msg(MW, CIRC_ACK, R2, 2, msg);
  expect_quiet(10);

  $display("step: a launch here carries this tile's K at its launch");
  fault_map.own_dead[MS] = 1'b1;
  tick(2);
  switch_front[PORT_LOCAL][N0] = 1'b1;
  serve_peek(PORT_LOCAL, data_head(at(1, 1), at(1, 3), 1'b0, 6'd7));
  expect_probe_any(MW, vc, h);
  if (launch_of(h).k != 3'd0 || launch_of(h).switch_tile != at(1, 1)) fail("K of the launch");

  $display("step: K changes, the open circuit keeps K = 0 and the retry takes the new K");
  cfg.k_distance = 3'd3;
  tick(2);
  send_msg(MW, CIRC_ACK, vc, 8'd0);
  expect_bind(PORT_LOCAL, N0, PORT_WEST, vc);
  send_msg(MW, CIRC_KILL, vc, 8'(lnc_probe_pkg::KILL_STUCK));
  expect_msg(MW, CIRC_ABORT, vc, -1, msg);
  expect_probe_any(MW, vc, h);
  if (launch_of(h).k != 3'd3 || !h.hold) fail("K of the retry");
  switch_front[PORT_LOCAL][N0] = 1'b0;
endtask

task automatic run_test(string name);
  case (name)
    "probe_identity": test_probe_identity();
    "probe_k_carried": test_probe_k_carried();
    "probe_k0": test_probe_k0();
    "probe_k2": test_probe_k2();
    "probe_nack": test_probe_nack();
    "probe_busy_claim": test_probe_busy_claim();
    "probe_complete_cache": test_probe_complete_cache();
    "probe_kill_retry": test_probe_kill_retry();
    "probe_decerr": test_probe_decerr();
    "probe_dead_uncommitted": test_probe_dead_uncommitted();
    "probe_dead_committed": test_probe_dead_committed();
    "probe_switch_complete": test_probe_switch_complete();
    "probe_kill_cut": test_probe_kill_cut();
    "probe_busy_retry": test_probe_busy_retry();
    "probe_destination": test_probe_destination();
    "probe_input_dead": test_probe_input_dead();
    "probe_ttl_hold": test_probe_ttl_hold();
    "probe_turn_back": test_probe_turn_back();
    "probe_parallel": test_probe_parallel();
    "probe_handover": test_probe_handover();
    "probe_wait": test_probe_wait();
    "model_pipe_no_bypass": test_probe_pipe_race(1'b0);
    "model_pipe_stall_only": test_probe_pipe_race(1'b1);
    "model_pipe_arrival_first": test_probe_arrival_first();
    "probe_notice_circuit": test_probe_notice_circuit();
    "probe_verdict_launch": test_probe_verdict_launch();
    "probe_verdict_kill": test_probe_verdict_kill();
    "probe_verdict_bound": test_probe_verdict_bound();
    "probe_dead_end": test_probe_dead_end();
    "probe_claim_kept": test_probe_claim_kept();
    "probe_claim_cfg": test_probe_claim_cfg();
    "probe_backoff_cap": test_probe_backoff_cap();
    "probe_wait_limit": test_probe_wait_limit();
    "probe_tag_reuse": test_probe_tag_reuse();
    "probe_tag_kill_behind_tail": test_probe_tag_kill_behind_tail();
    "probe_tags_full": test_probe_tags_full();
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask

// A notice whose port dies while it waits for its grant goes by a circuit
// E is dead and the budget is zero, so the class 0 packet from (0,0) to (3,1)
// ends with DECERR. Its notice is offered toward W, which then dies, so the
// offer is withdrawn and the notice leaves by a class 1 circuit through N.
task automatic test_probe_notice_circuit();
  head_t h;
  int waited;
  reset_dut(2);
  cfg.detour_limit = 4'd0;
  fault_map.own_dead = 4'b0010;
  tick(2);
  $display("step: class 0 head from S ends with DECERR, notice offered toward W");
  switch_front[PORT_SOUTH][N0] = 1'b1;
  serve_peek(PORT_SOUTH, data_head(at(0, 0), at(3, 1), 1'b0, 6'd25));
  waited = 0;
  while (!pin[PORT_SOUTH].notice_valid && waited < WAIT_CYCLES) begin
    tick();
    waited++;
  end
  if (!pin[PORT_SOUTH].notice_valid || pin[PORT_SOUTH].notice_port != PORT_WEST) begin
    fail("no notice toward W");
  end

  $display("step: W dies before the notice is sent");
  fault_map.own_dead = 4'b1010;
  waited = 0;
  while (pin[PORT_SOUTH].notice_valid && waited < WAIT_CYCLES) begin
    tick();
    waited++;
  end
  if (pin[PORT_SOUTH].notice_valid) fail("notice toward the dead port not withdrawn");
  expect_probe(MN, R1_0, h);
  send_msg(MN, CIRC_ACK, R1_0, 8'd0);
  send_msg(MN, CIRC_COMPLETE, R1_0);
  expect_bind(PORT_SOUTH, N0, PORT_NORTH, R1_0);
  waited = 0;
  while (!pin[PORT_SOUTH].notice_valid && waited < WAIT_CYCLES) begin
    tick();
    waited++;
  end
  if (!pin[PORT_SOUTH].notice_valid || pin[PORT_SOUTH].notice_head.dst != at(0, 0)
      || pin[PORT_SOUTH].notice_head.ret.tag != 6'd25 || pin[PORT_SOUTH].hold[N0]) begin
    fail("notice on the circuit");
  end
  switch_front[PORT_SOUTH][N0] = 1'b0;
  tick(2);
  notice_sent[PORT_SOUTH] = 1'b1;
  tick();
  notice_sent[PORT_SOUTH] = 1'b0;
  tick(3);
  if (pin[PORT_SOUTH].notice_valid || count_notice != 1 || count_dropped != 0) begin
    fail($sformatf("notice circuit end: %0d notices, %0d drops", count_notice, count_dropped));
  end
  expect_quiet(10);
endtask
