// Circuit tag tests of the probe unit

// Check the valid bits of both tags of one output VC and one input record pair
task automatic expect_tags(string what, int port, logic [VC_W-1:0] vc, bit out0, bit out1, int m,
                           logic [VC_W-1:0] in_vc, bit rec0, bit rec1);
  if (dut.out[out_index(port, vc, 0)].valid != out0 || dut.out[out_index(port, vc, 1)].valid != out1
      || dut.rec[rec_index(m, in_vc, 0)].valid != rec0
      || dut.rec[rec_index(m, in_vc, 1)].valid != rec1) begin
    fail($sformatf("%s: entries %0d%0d, records %0d%0d, expected %0d%0d and %0d%0d", what,
                   dut.out[out_index(port, vc, 0)].valid, dut.out[out_index(port, vc, 1)].valid,
                   dut.rec[rec_index(m, in_vc, 0)].valid, dut.rec[rec_index(m, in_vc, 1)].valid,
                   out0, out1, rec0, rec1));
  end
endtask

// Set up circuit A from W to E on tag 0 and pass its packet, leaving its COMPLETE out
task automatic open_first_circuit();
  circ_msg_t msg;
  head_t h;
  $display("step: circuit A crosses from W to E on tag 0 and commits");
  send_probe(MW, R0, probe_head(at(0, 1), at(3, 1), 8'd20, 4'd6, 3'd0, 1'b0, 6'd1, 4'd2));
  if (probe_k == 3'd0) expect_msg(MW, CIRC_ACK, R0, 0, msg, 0);
  expect_probe(ME, R0, h, 0);
  send_msg(ME, CIRC_ACK, R0, 8'd0);
  expect_bind(PORT_WEST, R0, PORT_EAST, R0);

  $display("step: A's packet leaves before its COMPLETE comes back");
  pass_packet(PORT_WEST, R0, PORT_EAST, R0, 3);
  tick(5);
  expect_tags("A held for its COMPLETE", PORT_EAST, R0, 1, 0, MW, R0, 1, 0);
endtask

// A VC freed behind its tail is taken by the next circuit before the old COMPLETE
task automatic test_probe_tag_reuse();
  circ_msg_t msg;
  head_t h;
  reset_dut(0);
  open_first_circuit();

  $display("step: circuit B takes the same VCs on tag 1");
  send_probe(MW, R0, probe_head(at(0, 1), at(3, 1), 8'd20, 4'd6, 3'd0, 1'b0, 6'd2, 4'd2));
  if (up_last[MW][R0] != 1'b1) fail("upstream did not take tag 1");
  expect_msg(MW, CIRC_ACK, R0, 0, msg, 1);
  expect_probe(ME, R0, h, 1);
  expect_quiet(10);
  expect_tags("A and B held", PORT_EAST, R0, 1, 1, MW, R0, 1, 1);

  $display("step: A's COMPLETE acts on tag 0 only");
  send_msg(ME, CIRC_COMPLETE, R0, 8'd0, '0, 1'b0, 0);
  expect_msg(MW, CIRC_COMPLETE, R0, -1, msg, 0);
  expect_quiet(10);
  expect_tags("A released", PORT_EAST, R0, 0, 1, MW, R0, 0, 1);
  if (dut.out[out_index(PORT_EAST, R0, 1)].cpl || dut.out[out_index(PORT_EAST, R0, 1)].com
      || dut.rec[rec_index(MW, R0, 1)].cpl || dut.rec[rec_index(MW, R0, 1)].drain
      || dut.rec[rec_index(MW, R0, 0)].drain) begin
    fail("B changed by A's COMPLETE, or a drain behind A's tail");
  end

  $display("step: B commits, passes and completes on tag 1");
  send_msg(ME, CIRC_ACK, R0, 8'd0);
  expect_bind(PORT_WEST, R0, PORT_EAST, R0);
  send_msg(ME, CIRC_COMPLETE, R0);
  expect_msg(MW, CIRC_COMPLETE, R0, -1, msg, 1);
  pass_packet(PORT_WEST, R0, PORT_EAST, R0, 2);
  tick(10);
  expect_tags("B released", PORT_EAST, R0, 0, 0, MW, R0, 0, 0);
  if (discards[PORT_WEST][R0] != 0) fail($sformatf("%0d discard cycles", discards[PORT_WEST][R0]));

  $display("step: the next circuit takes tag 0 again");
  send_probe(MW, R0, probe_head(at(0, 1), at(3, 1), 8'd20, 4'd6, 3'd0, 1'b0, 6'd3, 4'd2));
  expect_msg(MW, CIRC_ACK, R0, 0, msg, 0);
  expect_probe(ME, R0, h, 0);
  expect_quiet(10);
endtask

// KILL of a circuit whose tail has left, while the next circuit uses its VCs
task automatic test_probe_tag_kill_behind_tail();
  circ_msg_t msg;
  head_t h;
  reset_dut(0);
  open_first_circuit();

  $display("step: circuit B commits on tag 1 and its head waits in W's VC");
  send_probe(MW, R0, probe_head(at(0, 1), at(3, 1), 8'd20, 4'd6, 3'd0, 1'b0, 6'd2, 4'd2));
  expect_msg(MW, CIRC_ACK, R0, 0, msg, 1);
  expect_probe(ME, R0, h, 1);
  send_msg(ME, CIRC_ACK, R0, 8'd0);
  expect_bind(PORT_WEST, R0, PORT_EAST, R0);
  front_valid[PORT_WEST][R0] = 1'b1;
  front_kind[PORT_WEST][R0]  = FLIT_HEAD;
  tick(3);

  $display("step: KILL of A comes back on tag 0, cut");
  send_msg(ME, CIRC_KILL, R0, 8'(lnc_probe_pkg::KILL_DEAD), '{default: 1'b0, dead: 1'b1}, 1'b1, 0);
  expect_msg(MW, CIRC_KILL, R0, int'(lnc_probe_pkg::KILL_DEAD), msg, 0);
  if (!msg.cut) fail("KILL of A not marked cut");
  expect_msg(ME, CIRC_ABORT, R0, -1, msg, 0);
  tick(5);
  if (!dut.rec[rec_index(MW, R0, 0)].killed) fail("record of A not killed");
  expect_tags("A killed, B open", PORT_EAST, R0, 0, 1, MW, R0, 1, 1);

  $display("step: the ABORT of A frees only A's record");
  send_msg(MW, CIRC_ABORT, R0, 8'd0, '0, 1'b0, 0);
  tick(10);
  expect_tags("A gone", PORT_EAST, R0, 0, 1, MW, R0, 0, 1);
  if (dut.rec[rec_index(MW, R0, 0)].drain || dut.rec[rec_index(MW, R0, 1)].killed) begin
    fail("A's record drains, or B's record killed");
  end
  expect_quiet(10);

  $display("step: B's packet passes and B completes");
  front_valid[PORT_WEST][R0] = 1'b0;
  send_msg(ME, CIRC_COMPLETE, R0);
  expect_msg(MW, CIRC_COMPLETE, R0, -1, msg, 1);
  pass_packet(PORT_WEST, R0, PORT_EAST, R0, 3);
  tick(10);
  expect_tags("B released", PORT_EAST, R0, 0, 0, MW, R0, 0, 0);
  if (discards[PORT_WEST][R0] != 0) begin
    fail($sformatf("B's VC discarded for %0d cycles", discards[PORT_WEST][R0]));
  end
  expect_quiet(10);
endtask

// Both tags of the only free VC are held, so a third circuit is refused busy
task automatic test_probe_tags_full();
  circ_msg_t msg;
  head_t h;
  reset_dut(2);
  credit_full[PORT_EAST][R1] = 1'b0;
  credit_full[PORT_EAST][R2] = 1'b0;
  open_first_circuit();

  $display("step: circuit B from N takes E's VC on tag 1 and its packet leaves too");
  send_probe(MN, R0, probe_head(at(1, 0), at(3, 1), 8'd20, 4'd0, 3'd0, 1'b0, 6'd2, 4'd2));
  expect_probe(ME, R0, h, 1);
  send_msg(ME, CIRC_ACK, R0, 8'd0);
  expect_bind(PORT_NORTH, R0, PORT_EAST, R0);
  pass_packet(PORT_NORTH, R0, PORT_EAST, R0, 2);
  tick(5);
  expect_tags("A and B held", PORT_EAST, R0, 1, 1, MN, R0, 1, 0);

  $display("step: circuit C finds both tags held and is refused busy");
  send_probe(MS, R0, probe_head(at(1, 2), at(3, 1), 8'd20, 4'd0, 3'd1, 1'b0, 6'd3, 4'd2));
  expect_msg(MS, CIRC_NACK, R0, 19, msg, 0);
  if (!msg.cause.busy) fail("refusal not busy");
  expect_quiet(10);

  $display("step: A's COMPLETE frees tag 0 and C's retry takes it");
  send_msg(ME, CIRC_COMPLETE, R0, 8'd0, '0, 1'b0, 0);
  expect_msg(MW, CIRC_COMPLETE, R0, -1, msg, 0);
  tick(10);
  send_probe(MS, R0, probe_head(at(1, 2), at(3, 1), 8'd20, 4'd0, 3'd1, 1'b1, 6'd3, 4'd2));
  expect_probe(ME, R0, h, 0);
  expect_quiet(10);
  expect_tags("B and C held", PORT_EAST, R0, 1, 1, MS, R0, 1, 0);
endtask
