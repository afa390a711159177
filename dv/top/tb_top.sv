// Top testbench of the memory build

module tb_top;
  timeunit 1ps;
  timeprecision 1ps;

  import tb_top_pkg::*;
  import tb_top_agent_pkg::*;
  import tb_top_test_pkg::*;

  `include "tb_top_harness.svh"

  // Watch the NI-to-NI measurement points at mid-cycle, where the count is settled
  for (genvar y = 0; y < MESH_Y; y++) begin : g_probe_row
    for (genvar x = 0; x < MESH_X; x++) begin : g_probe_column
      always @(negedge clk_mesh) begin
        if (dut.g_row[y].g_column[x].u_tile.inject.valid) begin
          head_probe::flit(0, tile_of(x, y),
                           dut.g_row[y].g_column[x].u_tile.inject.sb.kind inside {lnc_pkg::FLIT_HEAD, lnc_pkg::FLIT_SINGLE},
                           dut.g_row[y].g_column[x].u_tile.inject.data[63:0]);
        end
        if (dut.g_row[y].g_column[x].u_tile.eject.valid) begin
          head_probe::flit(1, tile_of(x, y),
                           dut.g_row[y].g_column[x].u_tile.eject.sb.kind inside {lnc_pkg::FLIT_HEAD, lnc_pkg::FLIT_SINGLE},
                           dut.g_row[y].g_column[x].u_tile.eject.data[63:0]);
        end
        if (dut.g_row[y].g_column[x].u_tile.inject.valid &&
            dut.g_row[y].g_column[x].u_tile.inject.sb.kind inside {lnc_pkg::FLIT_HEAD, lnc_pkg::FLIT_SINGLE})
          head_probe::record(0, tile_of(x, y), dut.g_row[y].g_column[x].u_tile.inject.data[63:0]);
        if (dut.g_row[y].g_column[x].u_tile.eject.valid &&
            dut.g_row[y].g_column[x].u_tile.eject.sb.kind inside {lnc_pkg::FLIT_HEAD, lnc_pkg::FLIT_SINGLE})
          head_probe::record(1, tile_of(x, y), dut.g_row[y].g_column[x].u_tile.eject.data[63:0]);
      end
    end
  end

  // Link wires between tiles, by receiving tile and mesh port (0 N, 1 E, 2 S, 3 W)
  // A force is placed at the falling edge and the receiver captures the word at
  // the next rising edge, so a flipped word is seen exactly once.
  for (genvar y = 0; y < MESH_Y; y++) begin : g_link_row
    for (genvar x = 0; x < MESH_X; x++) begin : g_link_column
      for (genvar p = 0; p < 4; p++) begin : g_port
        localparam int NX = x + (p == 1) - (p == 3);
        localparam int NY = y + (p == 2) - (p == 0);
        if (NX >= 0 && NY >= 0 && NX < MESH_X && NY < MESH_Y) begin : g_wire
          localparam int T = y * MESH_X + x;
          localparam int N = NY * MESH_X + NX;
          localparam int Q = (p + 2) % 4;
          logic [LINK_W-1:0] flip_mask;
          bit flip_on = 0;
          bit cut_on = 0;

          always @(negedge clk_mesh) begin
            // Take off last cycle's flip
            if (flip_on) begin
              release dut.link_rx_word[T][p];
              flip_on = 0;
            end

            // Cut the wire, or flip bits of the next word
            if (link_force::cut[T][p] && !cut_on) begin
              force dut.link_rx_valid[T][p] = 1'b0;
              force dut.link_rx_word[T][p] = '0;
              cut_on = 1;
            end else if (!link_force::cut[T][p] && cut_on) begin
              release dut.link_rx_valid[T][p];
              release dut.link_rx_word[T][p];
              cut_on = 0;
            end else if (!cut_on && link_force::flip_bits[T][p] != 0 && dut.link_tx_valid[N][Q] === 1'b1) begin
              flip_mask = '0;
              while ($countones(flip_mask) < link_force::flip_bits[T][p]) flip_mask[$urandom_range(0, LINK_W - 1)] = 1'b1;
              force dut.link_rx_word[T][p] = dut.link_tx_word[N][Q] ^ flip_mask;
              flip_on = 1;
              link_force::flip_bits[T][p] = 0;
              link_force::flipped[T][p]++;
            end

            // Record the words that arrive intact
            if (!rst_mesh_n) begin
              link_watch::forget(T, p);
            end else if (!flip_on && dut.link_rx_valid[T][p] === 1'b1) begin
              link_watch::word(T, p, lnc_pkg::link_ctl_t'(dut.link_rx_word[T][p][LINK_W-1-:lnc_pkg::LINK_CTL_W]),
                               dut.link_rx_word[T][p][lnc_pkg::CRC_W+:64]);
            end
          end
        end
      end
    end
  end

`define LNC_CREDIT_ROUTER(y, x) dut.g_row[y].g_column[x].u_tile.u_core.u_router
`define LNC_CREDIT_CLK clk_mesh
`define LNC_CREDIT_RST_N rst_mesh_n
`define LNC_CREDIT_NVC (lnc_pkg::NUM_CLASSES * (NORMAL_VCS + RECOVERY_VCS))
`include "lnc_credit_links.svh"
`undef LNC_CREDIT_ROUTER
`undef LNC_CREDIT_CLK
`undef LNC_CREDIT_RST_N
`undef LNC_CREDIT_NVC

  // Run the selected test
  initial begin
    string name;
    top_env env;
    top_cut_tests tests;
    int unsigned value;
    if (!$value$plusargs("test=%s", name)) name = "smoke";
    if (name.len() > 4 && name.substr(0, 3) == "top_") name = name.substr(4, name.len() - 1);
    if ($value$plusargs("transactions=%d", value)) top_config::transactions = value;
    if ($value$plusargs("window=%d", value)) top_config::window = value;
    $display("test top_%s on a %0d x %0d mesh", name, MESH_X, MESH_Y);
    #1;
    env = new(name, tile_vifs, mesh);
    tests = new(env);
    tests.run();
    if (env.scoreboard.errors + tb_clock::assertion_errors != 0) begin
      $fatal(1, "FAIL top_%s: %0d errors, %0d assertion failures", name, env.scoreboard.errors,
             tb_clock::assertion_errors);
    end
    $display("PASS top_%s", name);
    $finish;
  end

endmodule
