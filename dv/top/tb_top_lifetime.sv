// Top testbench of an answer held in a router past its lifetime

module tb_top_lifetime;
  timeunit 1ps;
  timeprecision 1ps;

  import tb_top_pkg::*;
  import tb_top_agent_pkg::*;
  import tb_top_test_pkg::*;

  `include "tb_top_harness.svh"

`define LNC_CREDIT_ROUTER(y, x) dut.g_row[y].g_column[x].u_tile.u_core.u_router
`define LNC_CREDIT_CLK clk_mesh
`define LNC_CREDIT_RST_N rst_mesh_n
`define LNC_CREDIT_NVC (lnc_pkg::NUM_CLASSES * (NORMAL_VCS + RECOVERY_VCS))
`include "lnc_credit_links.svh"
`undef LNC_CREDIT_ROUTER
`undef LNC_CREDIT_CLK
`undef LNC_CREDIT_RST_N
`undef LNC_CREDIT_NVC

  localparam longint SLICE_CYCLES = longint'(1) << lnc_pkg::SLICE_W;
  localparam int HELD_SLICES = 16;
  localparam int TIMEOUT = 1000;

  longint slice_origin = -1;
  bit hold_west = 0;
  bit hold_on = 0;
  int expired_heads = 0;

  // Stall the west output of tile (1, 0), through which every answer to tile (0, 0) leaves
  // The link stays alive, since only the allocator's view of its readiness
  // is forced low, so the heads wait at the front of their input VCs.
  always @(negedge clk_mesh) begin
    if (hold_west && !hold_on) begin
      force dut.g_row[0].g_column[1].u_tile.u_core.u_router.link_ready[lnc_pkg::mesh_index(lnc_pkg::PORT_WEST)] = 1'b0;
      hold_on = 1;
    end else if (!hold_west && hold_on) begin
      release dut.g_row[0].g_column[1].u_tile.u_core.u_router.link_ready[lnc_pkg::mesh_index(lnc_pkg::PORT_WEST)];
      hold_on = 0;
    end
  end

  // Record the return handles of the read requests that tile (0, 0) injects
  lnc_pkg::ret_handle_t read_handles[$];

  always @(posedge clk_mesh) begin
    lnc_pkg::head_t head;
    head = lnc_pkg::head_t'(dut.g_row[0].g_column[0].u_tile.inject.data[63:0]);
    if (rst_mesh_n && dut.g_row[0].g_column[0].u_tile.inject.valid &&
        dut.g_row[0].g_column[0].u_tile.inject.sb.kind[0] && head.msg == lnc_pkg::MSG_READ_REQ) begin
      read_handles.push_back(head.ret);
    end
  end

  // Count heads that tile (0, 0) ejects poisoned
  always @(posedge clk_mesh) begin
    if (rst_mesh_n && dut.g_row[0].g_column[0].u_tile.eject.valid &&
        dut.g_row[0].g_column[0].u_tile.eject.sb.kind[0] && dut.g_row[0].g_column[0].u_tile.eject.sb.poison) begin
      expired_heads++;
      $display("[%0d] tile 0 ejected a poisoned head, %h", tb_clock::mesh_cycle,
               dut.g_row[0].g_column[0].u_tile.eject.data[63:0]);
    end
  end

  function automatic longint slice_of(longint cycle);
    return (cycle - slice_origin) / SLICE_CYCLES;
  endfunction

  task automatic wait_until(top_env env, longint cycle);
    while (tb_clock::mesh_cycle < cycle) begin
      if (cycle - tb_clock::mesh_cycle > 2000) begin
        env.wait_mesh(1000);
      end else begin
        env.wait_mesh(1);
      end
    end
  endtask

  // Hold a read's answer in the network until its epoch comes round, then read again on its tag
  // The new read takes the tag and epoch of the held one. Its slave answers
  // late, so the held answer is released while the new read is open.
  task automatic held_answer(top_env env);
    int source = tile_of(0, 0);
    int target = tile_of(1, 0);
    longint slice;
    longint released;
    axi_txn old_read;
    axi_txn new_read;

    fork
      begin
        wait (env.mesh.rst_n === 1'b1);
        slice_origin = tb_clock::mesh_cycle + 1;
      end
    join_none
    env.reset_all();
    env.set_ni_timeout(TIMEOUT);
    env.full_speed_ports();
    env.cycle_limit = slice_origin + (HELD_SLICES + 3) * SLICE_CYCLES;
    env.stall_limit = (HELD_SLICES + 2) * SLICE_CYCLES;
    env.note($sformatf("slices of %0d cycles from cycle %0d, NI_TIMEOUT %0d", SLICE_CYCLES, slice_origin,
                       TIMEOUT));

    // Send a read whose answer stops at the stalled port and times out
    hold_west = 1;
    env.wait_mesh(4);
    slice = slice_of(tb_clock::mesh_cycle);
    old_read = env.fixed_shape(env.make(source, target, AREA_PATTERN, 0), 3, 3, BURST_INCR);
    env.send(old_read);
    foreach (old_read.expected_resp[k]) old_read.expected_resp[k] = SLVERR;
    old_read.timeout_expected = 1;
    env.wait_done(old_read, 3 * TIMEOUT, "held read");
    env.note($sformatf("held read %s answered %s in slice %0d", old_read.describe(),
                       old_read.got_resp.size() == 0 ? "nothing" : resp_name(old_read.got_resp[0]), slice));

    // Read another page on the same tag once the epoch is back
    wait_until(env, slice_origin + (slice + HELD_SLICES) * SLICE_CYCLES + 200);
    env.slaves[target].latency_min = 600;
    env.slaves[target].latency_max = 600;
    new_read = env.fixed_shape(env.make(source, target, AREA_PATTERN, 0), 3, 3, BURST_INCR);
    env.send(new_read);
    env.wait_mesh(100);
    released = tb_clock::mesh_cycle;
    hold_west = 0;
    env.note($sformatf("answer held for %0d slices released, new read %s open", HELD_SLICES, new_read.describe()));
    env.wait_done(new_read, 3 * TIMEOUT, "new read");
    env.slaves[target].latency_min = 0;
    env.slaves[target].latency_max = 20;
    env.wait_quiet("reads after the release");

    // The new read must have taken the held read's tag and epoch
    if (read_handles.size() != 2) begin
      env.fail($sformatf("tile 0 injected %0d read requests, expected 2", read_handles.size()));
    end else begin
      env.note($sformatf("held read tag %0d epoch %0d, new read tag %0d epoch %0d", read_handles[0].tag,
                         read_handles[0].epoch, read_handles[1].tag, read_handles[1].epoch));
      if (read_handles[1] != read_handles[0]) env.fail("the new read took another tag or epoch than the held read");
    end

    // The held answer must end at the initiator without completing the new read
    if (new_read.got_resp.size() == 0 || new_read.got_resp[0] != OKAY) begin
      env.fail($sformatf("new read %s did not complete with OKAY", new_read.describe()));
    end
    if (expired_heads != 1) begin
      env.fail($sformatf("tile 0 ejected %0d poisoned heads after the release, expected the held answer alone",
                         expired_heads));
    end
    env.reg_check(source, REG_CNT_LATE, 1, "CNT_LATE");
    env.reg_check(source, REG_CNT_TIMEOUT, 1, "CNT_TIMEOUT");
    env.note($sformatf("held answer discarded at the initiator, released at cycle %0d", released));
  endtask

  // Run the test
  initial begin
    top_env env;
    if (MESH_X < 2) $fatal(1, "the lifetime test needs tiles (0, 0) and (1, 0)");
    $display("test top_lifetime on a %0d x %0d mesh, slices of %0d cycles", MESH_X, MESH_Y, SLICE_CYCLES);
    #1;
    env = new("lifetime", tile_vifs, mesh);
    env.start();
    held_answer(env);
    env.finish();
    if (env.scoreboard.errors + tb_clock::assertion_errors != 0) begin
      $fatal(1, "FAIL top_lifetime: %0d errors, %0d assertion failures", env.scoreboard.errors,
             tb_clock::assertion_errors);
    end
    $display("PASS top_lifetime");
    $finish;
  end

endmodule
