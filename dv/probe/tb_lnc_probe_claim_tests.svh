// Probe unit tests of verdicts, dead ends, claims and backoff

// Wait for the notice of port p and let the allocator send it
task automatic take_notice(int p, string what);
  int waited;
  waited = 0;
  while (!notice_valid_seen[p] && waited < WAIT_CYCLES) begin
    tick();
    waited++;
  end
  if (!notice_valid_seen[p]) begin
    fail($sformatf("no notice for %s", what));
    return;
  end
  $display("  cycle %0d: notice on port %0d VC %0d for %s", cycle, p, notice_vc_seen[p], what);
  tick(2);
  notice_sent[p] = 1'b1;
  tick();
  notice_sent[p] = 1'b0;
  tick(2);
endtask

// Hold every class 0 recovery VC of mesh output m with three young circuits from input from
task automatic fill_port(int m, int from, coord_t dst, logic [5:0] tag);
  head_t h;
  send_probe(from, R0, probe_head(at(0, 1), dst, 8'd20, 4'd0, 3'd0, 1'b0, tag, 4'd1));
  expect_probe(m, R0, h);
  send_probe(from, R1, probe_head(at(0, 1), dst, 8'd20, 4'd0, 3'd0, 1'b0, tag + 6'd1, 4'd1));
  expect_probe(m, R1, h);
  send_probe(from, R2, probe_head(at(0, 1), dst, 8'd20, 4'd0, 3'd0, 1'b0, tag + 6'd2, 4'd1));
  expect_probe(m, R2, h);
endtask

// A launch for a cut-off neighbor ends with DECERR and no probe
task automatic test_probe_verdict_launch();
  head_t h;
  reset_dut(2);
  fault_map.own_dead[ME] = 1'b1;
  fault_map.neighbor_dead[ME] = 4'b1111;
  tick(2);
  $display("step: young circuits hold every class 0 recovery VC of N");
  fill_port(MN, MS, at(1, 0), 6'd40);

  $display("step: a head for the cut-off neighbor (2,1) gets DECERR at its launch");
  switch_front[PORT_WEST][N0] = 1'b1;
  serve_peek(PORT_WEST, data_head(at(0, 1), at(2, 1), 1'b0, 6'd41));
  take_notice(PORT_WEST, "the cut-off neighbor");
  switch_front[PORT_WEST][N0] = 1'b0;
  expect_quiet(10);
  if (count_launched != 0 || count_notice != 1) begin
    fail($sformatf("%0d launches and %0d notices", count_launched, count_notice));
  end
  if (dut.claim[PORT_NORTH][0].valid) fail("claim set by a verdict");

  $display("step: a neighbor with one live link is searched");
  fault_map.own_dead[MS] = 1'b1;
  fault_map.neighbor_dead[MS] = 4'b1011;
  tick(10);
  switch_front[PORT_WEST][N0] = 1'b1;
  serve_peek(PORT_WEST, data_head(at(0, 1), at(1, 2), 1'b0, 6'd42));
  expect_probe(MW, R0, h);
  if (count_launched != 1 || count_notice != 1) fail("search past the live link");
  switch_front[PORT_WEST][N0] = 1'b0;
endtask

// A probe for a cut-off neighbor is answered with KILL(unreachable), and the
// switch router gives DECERR on it, also after a busy refusal and after a bind
task automatic test_probe_verdict_kill();
  circ_msg_t msg;
  head_t h;
  logic [VC_W-1:0] vc;
  int launched;
  reset_dut(2);
  fault_map.own_dead[ME] = 1'b1;
  fault_map.neighbor_dead[ME] = 4'b1111;
  tick(2);
  $display("step: a probe from W for the cut-off neighbor (2,1) is killed, not searched");
  send_probe(MW, R0, probe_head(at(0, 1), at(2, 1), 8'd20, 4'd6, 3'd0, 1'b0, 6'd50, 4'd2));
  expect_msg(MW, CIRC_KILL, R0, int'(lnc_probe_pkg::KILL_UNREACHABLE), msg);
  expect_quiet(10);
  send_msg(MW, CIRC_ABORT, R0);
  tick(10);
  if (dut.rec[rec_index(MW, R0, 0)].valid) fail("record not freed by ABORT");

  $display("step: a switch attempt refused busy at N gets KILL(unreachable) from S");
  fault_map = '0;
  fault_map.own_dead[ME] = 1'b1;
  tick(10);
  fill_port(MN, MS, at(1, 0), 6'd51);
  switch_front[PORT_WEST][N0] = 1'b1;
  serve_peek(PORT_WEST, data_head(at(0, 1), at(3, 1), 1'b0, 6'd52));
  expect_probe_any(MS, vc, h);
  if (!h.busy) fail("busy flag of the probe");
  send_msg(MS, CIRC_KILL, vc, 8'(lnc_probe_pkg::KILL_UNREACHABLE));
  expect_msg(MS, CIRC_ABORT, vc, -1, msg);
  take_notice(PORT_WEST, "KILL(unreachable) after a busy refusal");
  switch_front[PORT_WEST][N0] = 1'b0;
  launched = count_launched;
  expect_quiet(10);
  if (count_launched != launched || count_notice != 1) fail("retry after the verdict");

  $display("step: the cut-off entry answers the next launch for (3,1) at once");
  tick(10);
  switch_front[PORT_WEST][N0] = 1'b1;
  serve_peek(PORT_WEST, data_head(at(0, 1), at(3, 1), 1'b0, 6'd53));
  take_notice(PORT_WEST, "the cut-off entry");
  switch_front[PORT_WEST][N0] = 1'b0;
  expect_quiet(10);
  if (count_launched != launched || count_notice != 2) fail("launch despite the cut-off entry");

  $display("step: a fault map change flushes route entries and keeps the cut-off entry");
  fault_map.neighbor_dead[MW][0] = 1'b1;
  tick(10);
  switch_front[PORT_WEST][N0] = 1'b1;
  serve_peek(PORT_WEST, data_head(at(0, 1), at(3, 1), 1'b0, 6'd54));
  take_notice(PORT_WEST, "the cut-off entry after a flush");
  switch_front[PORT_WEST][N0] = 1'b0;
  expect_quiet(10);
  if (count_launched != launched || count_notice != 3) fail("cut-off entry lost in a flush");
endtask

// KILL(unreachable) after ACK(0) has bound the VC: rewind, then the notice
task automatic test_probe_verdict_bound();
  circ_msg_t msg;
  head_t h;
  reset_dut(2);
  fault_map.own_dead[ME] = 1'b1;
  tick(2);
  $display("step: a local head switches and its first hop commits");
  switch_front[PORT_LOCAL][N0] = 1'b1;
  serve_peek(PORT_LOCAL, data_head(at(1, 1), at(3, 1), 1'b0, 6'd55));
  expect_probe(MN, R0, h);
  send_msg(MN, CIRC_ACK, R0, 8'd0);
  expect_bind(PORT_LOCAL, N0, PORT_NORTH, R0);
  tick(1);
  if (!pin[PORT_LOCAL].hold[N0]) fail("hold with the bind");

  $display("step: KILL(unreachable) arrives after flits were read onto the hop");
  send_msg(MN, CIRC_KILL, R0, 8'(lnc_probe_pkg::KILL_UNREACHABLE));
  tick(8);
  if (rewinds[PORT_LOCAL][N0] != 1) fail("rewind before the notice");
  if (pin[PORT_LOCAL].hold[N0]) fail("hold after the verdict");
  expect_msg(MN, CIRC_ABORT, R0, -1, msg);
  take_notice(PORT_LOCAL, "a bound packet");
  switch_front[PORT_LOCAL][N0] = 1'b0;
  expect_quiet(20);
  if (count_launched != 1 || count_notice != 1) fail("retry after the verdict");
endtask

// A busy port to a dead-end neighbor is refused as dead
task automatic test_probe_dead_end();
  head_t h;
  logic [VC_W-1:0] vc;
  reset_dut(2);
  fault_map.own_dead[ME] = 1'b1;
  fault_map.neighbor_dead[MN] = 4'b1011;
  tick(2);
  $display("step: circuits for the dead-end tile (1,0) itself take every VC of N");
  fill_port(MN, MS, at(1, 0), 6'd60);

  $display("step: a head for (3,1) skips N without a busy flag or a claim");
  switch_front[PORT_WEST][N0] = 1'b1;
  serve_peek(PORT_WEST, data_head(at(0, 1), at(3, 1), 1'b0, 6'd61));
  expect_probe(MS, R0, h);
  if (h.busy) fail("busy flag from a dead end");
  if (dut.claim[PORT_NORTH][0].valid) fail("claim of a dead end");

  $display("step: without the dead end the same head is refused busy at N");
  send_msg(MS, CIRC_KILL, R0, 8'(lnc_probe_pkg::KILL_STUCK));
  fault_map.neighbor_dead[MN] = 4'b0000;
  expect_probe_any(MS, vc, h);
  if (!h.busy || !dut.claim[PORT_NORTH][0].valid) fail("busy refusal at a live neighbor");
  switch_front[PORT_WEST][N0] = 1'b0;
endtask

// A claim outlives its claimant's grant and holds back one VC while the claimant holds none
task automatic test_probe_claim_kept();
  circ_msg_t msg;
  head_t h;
  reset_dut(2);
  $display("step: three young circuits hold every class 0 recovery VC of E");
  send_probe(MN, R0, probe_head(at(1, 0), at(3, 1), 8'd20, 4'd0, 3'd0, 1'b0, 6'd11, 4'd1));
  expect_probe(ME, R0, h);
  send_probe(MN, R1, probe_head(at(1, 0), at(3, 1), 8'd20, 4'd0, 3'd0, 1'b0, 6'd12, 4'd1));
  expect_probe(ME, R1, h);
  send_probe(MN, R2, probe_head(at(1, 0), at(3, 1), 8'd20, 4'd0, 3'd0, 1'b0, 6'd13, 4'd1));
  expect_probe(ME, R2, h);

  $display("step: an older probe is refused busy and claims E");
  send_probe(MW, R0, probe_head(at(0, 1), at(3, 1), 8'd20, 4'd0, 3'd1, 1'b0, 6'd14, 4'd9));
  expect_msg(MW, CIRC_NACK, R0, 19, msg);
  if (!dut.claim[PORT_EAST][0].valid || dut.claim[PORT_EAST][0].age != 4'd9) fail("claim set");

  $display("step: a young circuit leaves E and the claimant's retry takes the VC");
  send_nack(ME, R0, 2'd1, 8'd17);
  expect_msg(MN, CIRC_NACK, R0, 16, msg);
  send_probe(MW, R0, probe_head(at(0, 1), at(3, 1), 8'd20, 4'd0, 3'd1, 1'b1, 6'd14, 4'd9));
  expect_probe(ME, R0, h);
  if (!dut.claim[PORT_EAST][0].valid) fail("claim cleared by the grant");

  $display("step: the claimant's attempt fails further on and backtracks");
  send_nack(ME, R0, 2'd2, 8'd10, 1'b1);
  expect_msg(MW, CIRC_NACK, R0, -1, msg);
  if (!dut.claim[PORT_EAST][0].valid) fail("claim lost with the NACK");

  $display("step: a younger newcomer is refused the held-back VC");
  send_probe(MS, R0, probe_head(at(1, 2), at(3, 1), 8'd20, 4'd0, 3'd1, 1'b0, 6'd15, 4'd1));
  expect_msg(MS, CIRC_NACK, R0, 19, msg);
  if (!msg.cause.busy) fail("newcomer refusal is busy");

  $display("step: once the claimant holds a VC of E, a younger packet takes another");
  send_probe(MW, R0, probe_head(at(0, 1), at(3, 1), 8'd20, 4'd0, 3'd1, 1'b1, 6'd14, 4'd9));
  expect_probe(ME, R0, h);
  send_nack(ME, R1, 2'd1, 8'd17);
  expect_msg(MN, CIRC_NACK, R1, 16, msg);
  send_probe(MS, R1, probe_head(at(1, 2), at(3, 1), 8'd20, 4'd0, 3'd1, 1'b0, 6'd16, 4'd1));
  expect_probe(ME, R1, h);

  $display("step: an older packet refused at E replaces the claim");
  send_probe(MN, R0, probe_head(at(1, 0), at(3, 1), 8'd20, 4'd0, 3'd1, 1'b0, 6'd17, 4'd12));
  expect_msg(MN, CIRC_NACK, R0, 19, msg);
  if (dut.claim[PORT_EAST][0].age != 4'd12) fail("claim not replaced by the older packet");

  $display("step: the older packet takes a VC and its COMPLETE clears its claim");
  send_nack(ME, R2, 2'd1, 8'd17);
  expect_msg(MN, CIRC_NACK, R2, 16, msg);
  send_probe(MN, R2, probe_head(at(1, 0), at(3, 1), 8'd20, 4'd0, 3'd1, 1'b1, 6'd17, 4'd12));
  expect_probe(ME, R2, h);
  send_msg(ME, CIRC_COMPLETE, R2);
  expect_msg(MN, CIRC_COMPLETE, R2, -1, msg);
  expect_bind(PORT_NORTH, R2, PORT_EAST, R2);
  tick(3);
  if (dut.claim[PORT_EAST][0].valid) fail("claim left after COMPLETE");
  expect_quiet(10);
endtask

// Busy failures in a row back off within 4 BACKOFF_LIMIT and keep the claim
task automatic test_probe_backoff_cap();
  circ_msg_t msg;
  head_t h;
  int last;
  int gap;
  logic [11:0] seq;
  logic [3:0] age;
  reset_dut(2);
  fault_map.own_dead[ME] = 1'b1;
  fault_map.own_dead[MS] = 1'b1;
  credit_full[PORT_WEST][R0] = 1'b0;
  credit_full[PORT_WEST][R1] = 1'b0;
  credit_full[PORT_WEST][R2] = 1'b0;
  tick(2);
  $display("step: younger circuits hold every class 0 recovery VC of N, W waits for credits");
  fill_port(MN, MW, at(1, 0), 6'd31);

  $display("step: the switch attempts meet only busy ports, eight times in a row");
  switch_front[PORT_LOCAL][N0] = 1'b1;
  serve_peek(PORT_LOCAL, data_head(at(1, 1), at(3, 1), 1'b0, 6'd7));
  seq  = dut.context_seq[0][0];
  age  = 4'd3;
  last = cycle;
  for (int n = 1; n <= 8; n++) begin
    int waited;
    waited = 0;
    while (dut.context_seq[0][0] == seq && waited < 200) begin
      tick();
      waited++;
    end
    gap  = cycle - last;
    last = cycle;
    seq  = dut.context_seq[0][0];
    $display("  cycle %0d: attempt %0d, %0d cycles after the last", cycle, n + 1, gap);
    if (gap > 4 * 8 + 16) fail($sformatf("interval %0d above 4 BACKOFF_LIMIT", gap));
    if (age != 4'hF) age++;
    if (dut.context_head[0][0].age != age) begin
      fail($sformatf("rank age %0d, expected %0d", dut.context_head[0][0].age, age));
    end
    if (!dut.claim[PORT_NORTH][0].valid || dut.claim[PORT_NORTH][0].owner.switch_context != 5'd0)
    begin
      fail("claim lapsed between attempts");
    end
  end
  if (count_launched != 0 || count_notice != 0) fail("no probe and no DECERR while busy");

  $display("step: a VC of N frees and the claimant takes it");
  send_nack(MN, R0, 2'd1, 8'd17);
  expect_msg(MW, CIRC_NACK, R0, 16, msg);
  expect_probe(MN, R0, h);
  if (!h.hold || h.age != age) fail("retry fields");
  switch_front[PORT_LOCAL][N0] = 1'b0;
endtask

// The fifth wait in a row counts as a busy failure
task automatic test_probe_wait_limit();
  head_t h;
  int waited;
  localparam logic [VC_W-1:0] N1 = 4'd1;
  reset_dut(0);
  fault_map.own_dead = 4'b0111;
  tick(2);
  $display("step: this router's own circuits take every class 0 recovery VC of W");
  switch_front[PORT_LOCAL][N0] = 1'b1;
  switch_front[PORT_LOCAL][N1] = 1'b1;
  serve_peek_vc(PORT_LOCAL, N0, data_head(at(1, 1), at(3, 1), 1'b0, 6'd1));
  serve_peek_vc(PORT_LOCAL, N1, data_head(at(1, 1), at(3, 1), 1'b0, 6'd2));
  expect_probe(MW, R0, h);
  expect_probe(MW, R1, h);
  switch_front[PORT_WEST][N0] = 1'b1;
  serve_peek_vc(PORT_WEST, N0, data_head(at(0, 1), at(3, 1), 1'b0, 6'd3));
  expect_probe(MW, R2, h);

  $display("step: a fourth head waits four times, then backs off");
  switch_front[PORT_WEST][N1] = 1'b1;
  serve_peek_vc(PORT_WEST, N1, data_head(at(0, 1), at(3, 1), 1'b0, 6'd4));
  waited = 0;
  while (dut.g_switch[PORT_WEST].u_switch.g_context[1].u_context.state != lnc_probe_pkg::CTX_BACKOFF
         && waited < 6 * lnc_probe_pkg::WAIT_CYCLES) begin
    tick();
    waited++;
  end
  $display("  cycle %0d: context state %s after %0d cycles", cycle,
           dut.g_switch[PORT_WEST].u_switch.g_context[1].u_context.state.name(), waited);
  if (dut.g_switch[PORT_WEST].u_switch.g_context[1].u_context.state != lnc_probe_pkg::CTX_BACKOFF)
  begin
    fail("no backoff after four waits");
  end else if (waited < 4 * lnc_probe_pkg::WAIT_CYCLES) begin
    fail($sformatf("backoff after %0d cycles, before four waits", waited));
  end
  if (count_launched != 3) fail($sformatf("%0d launches", count_launched));
  switch_front[PORT_WEST][N1] = 1'b0;
endtask

// Wait for the claim of E, class 0, to be set or to lapse
task automatic wait_claim_east(bit valid, int limit, output int waited);
  waited = 0;
  while (dut.claim[PORT_EAST][0].valid != valid && waited < limit) begin
    tick();
    waited++;
  end
endtask

// A claim keeps the timeout it was loaded with when ROUTE_CFG changes
task automatic test_probe_claim_cfg();
  localparam int SLACK = 4;
  circ_msg_t msg;
  head_t h;
  int step_wait;
  int high_timeout;
  int low_timeout;
  int timer;
  int timer_at_set;
  int set_cycle;
  int waited;
  reset_dut(2);
  step_wait = int'(dut.u_claim.STEP_WAIT);
  high_timeout = int'(lnc_probe_pkg::claim_timeout_of(8'd255, 8'd255,
                                                      lnc_probe_pkg::BACKOFF_W'(step_wait)));
  low_timeout = int'(lnc_probe_pkg::claim_timeout_of(8'd8, 8'd0,
                                                     lnc_probe_pkg::BACKOFF_W'(step_wait)));
  $display("  claim timeout %0d at PROBE_TTL 255 and BACKOFF_LIMIT 255, %0d at 8 and 0",
           high_timeout, low_timeout);

  $display("step: the largest budgets, and three young circuits hold every class 0 recovery VC of E");
  cfg.probe_ttl = 8'd255;
  cfg.backoff_limit = 8'd255;
  tick(2);
  send_probe(MN, R0, probe_head(at(1, 0), at(3, 1), 8'd20, 4'd0, 3'd0, 1'b0, 6'd11, 4'd1));
  expect_probe(ME, R0, h);
  send_probe(MN, R1, probe_head(at(1, 0), at(3, 1), 8'd20, 4'd0, 3'd0, 1'b0, 6'd12, 4'd1));
  expect_probe(ME, R1, h);
  send_probe(MN, R2, probe_head(at(1, 0), at(3, 1), 8'd20, 4'd0, 3'd0, 1'b0, 6'd13, 4'd1));
  expect_probe(ME, R2, h);

  $display("step: an older probe is refused busy and claims E with the large timeout");
  send_probe(MW, R0, probe_head(at(0, 1), at(3, 1), 8'd20, 4'd0, 3'd1, 1'b0, 6'd14, 4'd9));
  wait_claim_east(1'b1, WAIT_CYCLES, waited);
  set_cycle = cycle;
  timer_at_set = int'(dut.u_claim.claim_timer[PORT_EAST][0]);
  $display("  cycle %0d: claim set, timer %0d", cycle, timer_at_set);
  if (!dut.claim[PORT_EAST][0].valid) fail("no claim");
  if (timer_at_set != high_timeout) begin
    fail($sformatf("timer %0d at the claim, timeout %0d", timer_at_set, high_timeout));
  end
  expect_msg(MW, CIRC_NACK, R0, 19, msg);

  $display("step: ROUTE_CFG lowers PROBE_TTL to 8 and BACKOFF_LIMIT to 0 while the claim is held");
  cfg.probe_ttl = 8'd8;
  cfg.backoff_limit = 8'd0;
  tick(SLACK);
  timer = int'(dut.u_claim.claim_timer[PORT_EAST][0]);
  $display("  cycle %0d: timer %0d, timeout of the new budgets %0d", cycle, timer, low_timeout);
  if (timer != timer_at_set - (cycle - set_cycle)) begin
    fail($sformatf("timer %0d changed by the write", timer));
  end

  $display("step: the claim lapses when the timer loaded at the claim runs out");
  wait_claim_east(1'b0, high_timeout + WAIT_CYCLES, waited);
  $display("  cycle %0d: claim lapsed %0d cycles after it was set", cycle, cycle - set_cycle);
  if (dut.claim[PORT_EAST][0].valid) fail("claim never lapsed");
  if (cycle - set_cycle < high_timeout || cycle - set_cycle > high_timeout + SLACK) begin
    fail($sformatf("claim lapsed after %0d cycles, loaded with %0d", cycle - set_cycle,
                   high_timeout));
  end

  $display("step: the next busy refusal claims E with the timeout of the new budgets");
  send_probe(MW, R0, probe_head(at(0, 1), at(3, 1), 8'd20, 4'd0, 3'd1, 1'b0, 6'd14, 4'd9));
  wait_claim_east(1'b1, WAIT_CYCLES, waited);
  set_cycle = cycle;
  timer = int'(dut.u_claim.claim_timer[PORT_EAST][0]);
  $display("  cycle %0d: claim set, timer %0d", cycle, timer);
  if (timer != low_timeout) begin
    fail($sformatf("timer %0d at the claim, timeout %0d", timer, low_timeout));
  end
  expect_msg(MW, CIRC_NACK, R0, 19, msg);

  $display("step: raising the budgets leaves the running timer alone");
  cfg.probe_ttl = 8'd255;
  cfg.backoff_limit = 8'd255;
  wait_claim_east(1'b0, high_timeout + WAIT_CYCLES, waited);
  $display("  cycle %0d: claim lapsed %0d cycles after it was set", cycle, cycle - set_cycle);
  if (cycle - set_cycle < low_timeout || cycle - set_cycle > low_timeout + SLACK) begin
    fail($sformatf("claim lapsed after %0d cycles, loaded with %0d", cycle - set_cycle,
                   low_timeout));
  end
  expect_quiet(10);
endtask
