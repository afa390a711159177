// Buffer test acceptance testbench of the memory build

module tb_top_bist;
  timeunit 1ps;
  timeprecision 1ps;

  import tb_top_pkg::*;
  import tb_top_agent_pkg::*;
  import tb_top_test_pkg::*;
  import tb_top_bist_pkg::*;

  `include "tb_top_harness.svh"

`define TB_BIST_ROUTER(y, x) dut.g_row[y].g_column[x].u_tile.u_core.u_router
`define TB_BIST_IBUF(y, x, p) `TB_BIST_ROUTER(y, x).g_input[p].u_ibuf

  // Apply the slot faults of every input pool
  // Each faulty cell is set again at every falling edge of the mesh clock.
  // The pool reads its RAM and its slot sideband at rising edges only, so
  // every read sees the faulty value, as with a force of the cell.
  for (genvar y = 0; y < MESH_Y; y++) begin : g_fault_row
    for (genvar x = 0; x < MESH_X; x++) begin : g_fault_column
      for (genvar p = 0; p < PORTS; p++) begin : g_fault_port
        localparam int unsigned TILE = y * MESH_X + x;
        localparam int unsigned SLOTS = lnc_ibuf_pkg::pool_slot_count(
            NUM_VC, NUM_RVC, VC_DEPTH, RVC_DEPTH, p == 0
        );

        for (genvar k = 0; k < SLICES; k++) begin : g_slice
          always @(negedge clk_mesh) begin
            if (fault_table::ram_count[TILE][p] != 0) begin
              for (int i = 0; i < fault_table::ram[TILE][p].size(); i++) begin
                slot_fault fault;
                logic current;
                logic aggressor;
                logic value;
                fault = fault_table::ram[TILE][p][i];
                if (fault.bit_index / MACRO_BITS == k) begin
                  current = `TB_BIST_IBUF(y, x, p).u_ram.g_macros.g_bank[0].g_slice[k].u_macro.memory[
                      fault.slot][fault.bit_index%MACRO_BITS];
                  aggressor = 1'bx;
                  if (fault.kind == COUPLING) begin
                    aggressor = `TB_BIST_IBUF(y, x, p).u_ram.g_macros.g_bank[0].g_slice[k].u_macro.memory[
                        fault.aggressor][fault.aggressor_bit%MACRO_BITS];
                  end
                  value = fault.next_value(current, aggressor);
                  if (value !== current) begin
                    `TB_BIST_IBUF(y, x, p).u_ram.g_macros.g_bank[0].g_slice[k].u_macro.memory[
                        fault.slot][fault.bit_index%MACRO_BITS] = value;
                  end
                end
              end
            end
          end
        end

        always @(negedge clk_mesh) begin
          if (fault_table::side_count[TILE][p] != 0) begin
            for (int i = 0; i < fault_table::side[TILE][p].size(); i++) begin
              slot_fault fault;
              logic current;
              logic value;
              fault = fault_table::side[TILE][p][i];
              current = `TB_BIST_IBUF(y, x, p).side_q[fault.slot][fault.bit_index];
              value = fault.next_value(current, 1'bx);
              if (value !== current) `TB_BIST_IBUF(y, x, p).side_q[fault.slot][fault.bit_index] = value;
            end
          end
        end

        // Keep the fault paths within one macro bank
        initial begin
          if (SLOTS > MACRO_WORDS) $fatal(1, "pool of %0d slots spans two macro banks", SLOTS);
        end
      end
    end
  end

  // Check the credit invariant of every link in both directions
  // The taps are those of the credit checker of dv/checkers, which binds to
  // the router mesh testbench only.
  for (genvar y = 0; y < MESH_Y; y++) begin : g_credit_row
    for (genvar x = 0; x < MESH_X; x++) begin : g_credit_column
      for (genvar m = 0; m < lnc_pkg::NUM_MESH_PORTS; m++) begin : g_link
        localparam int NEIGHBOR_X = (m == 1) ? x + 1 : (m == 3) ? x - 1 : x;
        localparam int NEIGHBOR_Y = (m == 0) ? y - 1 : (m == 2) ? y + 1 : y;
        localparam int OUT_PORT = m + 1;
        localparam int IN_PORT = (m + 2) % lnc_pkg::NUM_MESH_PORTS + 1;

        if (NEIGHBOR_X >= 0 && NEIGHBOR_X < MESH_X && NEIGHBOR_Y >= 0 && NEIGHBOR_Y < MESH_Y) begin : g_neighbor
          logic [NVC-1:0] granted;
          logic [NVC-1:0] returned;
          logic [NVC-1:0] grown;
          logic [NVC-1:0] given;

          for (genvar v = 0; v < NVC; v++) begin : g_vc
            assign granted[v] = `TB_BIST_ROUTER(y, x).u_xbar.g_out[OUT_PORT].u_out.g_vc[v].granted;
            assign returned[v] = `TB_BIST_ROUTER(y, x).u_xbar.g_out[OUT_PORT].u_out.g_vc[v].returned;
            assign grown[v] = `TB_BIST_ROUTER(y, x).u_xbar.g_out[OUT_PORT].u_out.g_vc[v].grow;
            assign given[v] = `TB_BIST_ROUTER(y, x).u_xbar.g_out[OUT_PORT].u_out.g_vc[v].give;
          end

          lnc_credit_link_chk #(
              .NVC (NVC),
              .LINK($sformatf("link (%0d,%0d) port %0d", x, y, OUT_PORT))
          ) u_credit_chk (
              .clk     (clk_mesh),
              .rst_n   (rst_mesh_n),
              .enable  (!`TB_BIST_ROUTER(y, x).link_dead[m] && !`TB_BIST_ROUTER(NEIGHBOR_Y, NEIGHBOR_X).link_dead[(m+2)%4]),
              .granted (granted),
              .returned(returned),
              .grown   (grown),
              .given   (given),
              .counter (`TB_BIST_ROUTER(y, x).u_xbar.g_out[OUT_PORT].u_out.counter),
              .written (`TB_BIST_ROUTER(NEIGHBOR_Y, NEIGHBOR_X).g_input[IN_PORT].u_ibuf.write_valid),
              .occupied(`TB_BIST_ROUTER(NEIGHBOR_Y, NEIGHBOR_X).g_input[IN_PORT].u_ibuf.count),
              .depth   (`TB_BIST_ROUTER(NEIGHBOR_Y, NEIGHBOR_X).g_input[IN_PORT].u_ibuf.depth),
              .message (`TB_BIST_ROUTER(NEIGHBOR_Y, NEIGHBOR_X).g_input[IN_PORT].u_ibuf.credit_msg),
              .yield_valid(`TB_BIST_ROUTER(NEIGHBOR_Y, NEIGHBOR_X).g_input[IN_PORT].u_ibuf.yield_valid),
              .yield_vc(`TB_BIST_ROUTER(NEIGHBOR_Y, NEIGHBOR_X).g_input[IN_PORT].u_ibuf.yield_vc)
          );
        end
      end
    end
  end

  // Check that the local port of every router stays known
  // The buffer test sends SHRINK and GROW to the NI as well as to the
  // neighbors, so an unknown credit message here is its first symptom.
  for (genvar y = 0; y < MESH_Y; y++) begin : g_known_row
    for (genvar x = 0; x < MESH_X; x++) begin : g_known_column
      bit reported = 0;

      always @(posedge clk_mesh) begin
        if (rst_mesh_n === 1'b1 && !reported) begin
          if ($isunknown(dut.g_row[y].g_column[x].u_tile.inject_credit.msg) ||
              $isunknown(dut.g_row[y].g_column[x].u_tile.eject.valid) ||
              (dut.g_row[y].g_column[x].u_tile.eject.valid === 1'b1 &&
               $isunknown(dut.g_row[y].g_column[x].u_tile.eject.sb))) begin
            reported = 1;
            tb_clock::assertion_failed($sformatf(
                "tile %0d local port unknown: inject credit %p, eject valid %b sideband %p", y * MESH_X + x,
                dut.g_row[y].g_column[x].u_tile.inject_credit.msg, dut.g_row[y].g_column[x].u_tile.eject.valid,
                dut.g_row[y].g_column[x].u_tile.eject.sb));
          end
        end
      end
    end
  end

  // Trace the service commands of one pool
  // Give +trace_pool=T,P to print every take, return, retire and raw write
  // of input port P of tile T.
  int trace_tile = -1;
  int trace_port = -1;

  initial begin
    string text;
    if ($value$plusargs("trace_pool=%s", text)) void'($sscanf(text, "%d,%d", trace_tile, trace_port));
  end

  for (genvar y = 0; y < MESH_Y; y++) begin : g_trace_row
    for (genvar x = 0; x < MESH_X; x++) begin : g_trace_column
      for (genvar p = 0; p < PORTS; p++) begin : g_trace_port
        logic [2:0] requests_q = '0;

        always @(posedge clk_mesh) begin
          if (trace_tile == y * MESH_X + x && trace_port == p && rst_mesh_n === 1'b1) begin
            if ({`TB_BIST_IBUF(y, x, p).bist.take_valid, `TB_BIST_IBUF(y, x, p).bist.return_valid,
                 `TB_BIST_IBUF(y, x, p).bist.retire_valid} & ~requests_q)
              $display("[%0d] pool trace: request take %b slot %0d, return %b slot %0d, retire %b slot %0d, spares free %0d",
                       tb_clock::mesh_cycle, `TB_BIST_IBUF(y, x, p).bist.take_valid,
                       `TB_BIST_IBUF(y, x, p).bist.take_slot, `TB_BIST_IBUF(y, x, p).bist.return_valid,
                       `TB_BIST_IBUF(y, x, p).bist.return_slot, `TB_BIST_IBUF(y, x, p).bist.retire_valid,
                       `TB_BIST_IBUF(y, x, p).bist.retire_slot, `TB_BIST_IBUF(y, x, p).bist.spares_free);
            requests_q <= {`TB_BIST_IBUF(y, x, p).bist.take_valid, `TB_BIST_IBUF(y, x, p).bist.return_valid,
                           `TB_BIST_IBUF(y, x, p).bist.retire_valid};
            if (`TB_BIST_IBUF(y, x, p).bist.take_valid && `TB_BIST_IBUF(y, x, p).bist.take_done)
              $display("[%0d] pool trace: take slot %0d", tb_clock::mesh_cycle, `TB_BIST_IBUF(y, x, p).bist.take_slot);
            if (`TB_BIST_IBUF(y, x, p).bist.return_valid && `TB_BIST_IBUF(y, x, p).bist.return_done)
              $display("[%0d] pool trace: return slot %0d", tb_clock::mesh_cycle, `TB_BIST_IBUF(y, x, p).bist.return_slot);
            if (`TB_BIST_IBUF(y, x, p).bist.retire_valid && `TB_BIST_IBUF(y, x, p).bist.retire_done)
              $display("[%0d] pool trace: retire slot %0d", tb_clock::mesh_cycle, `TB_BIST_IBUF(y, x, p).bist.retire_slot);
            if (`TB_BIST_IBUF(y, x, p).bist.access_valid && `TB_BIST_IBUF(y, x, p).bist.access_ready)
              $display("[%0d] pool trace: raw %s slot %0d", tb_clock::mesh_cycle,
                       `TB_BIST_IBUF(y, x, p).bist.access_write ? "write" : "read", `TB_BIST_IBUF(y, x, p).bist.access_slot);
          end
        end
      end
    end
  end

  // Log retirements and failures at the router ports
  for (genvar y = 0; y < MESH_Y; y++) begin : g_log_row
    for (genvar x = 0; x < MESH_X; x++) begin : g_log_column
      always @(posedge clk_mesh) begin
        if (rst_mesh_n === 1'b1) begin
          for (int p = 0; p < PORTS; p++) begin
            if (dut.g_row[y].g_column[x].u_tile.u_core.u_router.events.slot_retired[p] === 1'b1)
              pool_log::slot_retired(y * MESH_X + x, p);
            if (dut.g_row[y].g_column[x].u_tile.u_core.u_router.slot_port_failed[p] === 1'b1)
              pool_log::port_failed(y * MESH_X + x, p);
          end
        end
      end
    end
  end

  // Watch for a tail flit that waits at the front of a VC of one tile
  for (genvar p = 0; p < PORTS; p++) begin : g_tail_port
    for (genvar v = 0; v < NVC; v++) begin : g_tail_vc
      if (p != 0 || !lnc_pkg::vc_is_recovery(lnc_pkg::VC_W'(v), NUM_VC, NUM_RVC)) begin : g_watch
        int last_slot = -1;

        always @(negedge clk_mesh) begin
          int slot;
          if (tail_watch::armed && !tail_watch::found) begin
            slot = -1;
            if (`TB_BIST_IBUF(TAIL_TILE / MESH_X, TAIL_TILE % MESH_X, p).ivc.front_valid[v] === 1'b1 &&
                `TB_BIST_IBUF(TAIL_TILE / MESH_X, TAIL_TILE % MESH_X, p).ivc.front_kind[v] === lnc_pkg::FLIT_TAIL) begin
              slot = int'(`TB_BIST_IBUF(TAIL_TILE / MESH_X, TAIL_TILE % MESH_X, p).g_vc[v].g_ring.u_vc.front_slot_q);
            end
            if (slot >= 0 && slot == last_slot) tail_watch::seen(p, v, slot);
            last_slot = slot;
          end
        end
      end
    end
  end

  // Run the selected test
  initial begin
    string name;
    string run_name;
    top_env env;
    bist_tests tests;
    int unsigned value;
    if (!$value$plusargs("test=%s", name)) name = "bist_detect";
    if (!$value$plusargs("name=%s", run_name)) run_name = name;
    if ($value$plusargs("window=%d", value)) top_config::window = value;
    $display("test %s on a %0d x %0d mesh", name, MESH_X, MESH_Y);
    #1;
    env = new(name, tile_vifs, mesh);
    tests = new(env);
    tests.run();
    if (env.scoreboard.errors + tb_clock::assertion_errors != 0) begin
      $display("FAIL %s", run_name);
      $fatal(1, "%s: %0d errors, %0d assertion failures", run_name, env.scoreboard.errors,
             tb_clock::assertion_errors);
    end
    $display("PASS %s", run_name);
    $finish;
  end

endmodule

`undef TB_BIST_IBUF
`undef TB_BIST_ROUTER
