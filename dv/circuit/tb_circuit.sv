// Circuit testbench

`ifndef TB_CIRCUIT_X
`define TB_CIRCUIT_X 4
`endif
`ifndef TB_CIRCUIT_Y
`define TB_CIRCUIT_Y 4
`endif
`ifndef TB_CIRCUIT_FLIT_W
`define TB_CIRCUIT_FLIT_W lnc_pkg::FLIT_W_DEFAULT
`endif
`ifndef TB_CIRCUIT_NUM_VC
`define TB_CIRCUIT_NUM_VC lnc_pkg::NUM_VC_DEFAULT
`endif
`ifndef TB_CIRCUIT_NUM_RVC
`define TB_CIRCUIT_NUM_RVC lnc_pkg::NUM_RVC_DEFAULT
`endif
`ifndef TB_CIRCUIT_VC_DEPTH
`define TB_CIRCUIT_VC_DEPTH lnc_pkg::VC_DEPTH_DEFAULT
`endif
`ifndef TB_CIRCUIT_RVC_DEPTH
`define TB_CIRCUIT_RVC_DEPTH lnc_pkg::RVC_DEPTH_DEFAULT
`endif

module tb_circuit #(
    parameter int unsigned MESH_X = `TB_CIRCUIT_X,
    parameter int unsigned MESH_Y = `TB_CIRCUIT_Y,
    parameter int unsigned FLIT_W = `TB_CIRCUIT_FLIT_W,
    parameter int unsigned NUM_VC = `TB_CIRCUIT_NUM_VC,
    parameter int unsigned NUM_RVC = `TB_CIRCUIT_NUM_RVC,
    parameter int unsigned VC_DEPTH = `TB_CIRCUIT_VC_DEPTH,
    parameter int unsigned RVC_DEPTH = `TB_CIRCUIT_RVC_DEPTH
);
  import lnc_pkg::*;
  import tb_circuit_pkg::*;
  import tb_circuit_test_pkg::*;

  localparam int unsigned TILES = MESH_X * MESH_Y;
  localparam int unsigned LINK_W = link_word_w(FLIT_W);
  localparam int unsigned CONTEXTS = NUM_CLASSES * NUM_VC;

  tb_circuit_if bus ();

  logic clk = 1'b0;

  always #5 clk = ~clk;

  assign bus.clk = clk;

  // Link words by sending tile
  logic [3:0] link_tx_valid[TILES];
  logic [3:0][LINK_W-1:0] link_tx_word[TILES];

  for (genvar y = 0; y < MESH_Y; y++) begin : g_row
    for (genvar x = 0; x < MESH_X; x++) begin : g_col
      localparam int unsigned TILE = y * MESH_X + x;
      localparam int NEIGHBOR[4] = '{
          y > 0 ? TILE - MESH_X : -1,
          x < MESH_X - 1 ? TILE + 1 : -1,
          y < MESH_Y - 1 ? TILE + MESH_X : -1,
          x > 0 ? TILE - 1 : -1
      };

      lnc_flit_if #(.FLIT_W(FLIT_W)) inject ();
      lnc_credit_if inject_credit ();
      lnc_flit_if #(.FLIT_W(FLIT_W)) eject ();
      lnc_credit_if eject_credit ();
      logic [3:0] link_rx_valid;
      logic [3:0][LINK_W-1:0] link_rx_word;
      coord_t tile;

      assign tile.x = COORD_W'(x);
      assign tile.y = COORD_W'(y);

      // Join the local ports to the sources and sinks
      assign inject.valid = bus.inject_valid[TILE];
      assign inject.sb = bus.inject_sb[TILE];
      assign inject.data = bus.inject_data[TILE][FLIT_W-1:0];
      assign eject_credit.msg = bus.eject_credit[TILE];
      assign bus.inject_credit[TILE] = inject_credit.msg;
      assign bus.eject_valid[TILE] = eject.valid;
      assign bus.eject_sb[TILE] = eject.sb;
      assign bus.eject_data[TILE] = FLIT_W_MAX'(eject.data);

      // Take each link from the neighbor's opposite port, through the fault controls
      for (genvar m = 0; m < 4; m++) begin : g_port
        localparam int OPPOSITE = (m + 2) % 4;

        assign bus.tx_valid[TILE][m] = link_tx_valid[TILE][m];
        assign bus.tx_word[TILE][m]  = LINK_W_MAX'(link_tx_word[TILE][m]);

        if (NEIGHBOR[m] >= 0) begin : g_link
          logic cut;
          logic corrupt;

          assign cut = bus.link_cut[NEIGHBOR[m]][OPPOSITE];
          assign corrupt = bus.link_corrupt[NEIGHBOR[m]][OPPOSITE];
          assign link_rx_valid[m] = link_tx_valid[NEIGHBOR[m]][OPPOSITE] && !cut;

          // Flip the lowest CRC bit, so the word fails its check and nothing else changes
          assign link_rx_word[m] = link_tx_word[NEIGHBOR[m]][OPPOSITE] ^ LINK_W'(corrupt);
        end else begin : g_edge
          assign link_rx_valid[m] = 1'b0;
          assign link_rx_word[m]  = '0;
        end
      end

      lnc_router #(
          .FLIT_W   (FLIT_W),
          .MESH_X   (MESH_X),
          .MESH_Y   (MESH_Y),
          .NUM_VC   (NUM_VC),
          .NUM_RVC  (NUM_RVC),
          .VC_DEPTH (VC_DEPTH),
          .RVC_DEPTH(RVC_DEPTH)
      ) u_router (
          .clk                    (clk),
          .rst_n                  (bus.rst_n),
          .tile                   (tile),
          .cfg                    (bus.cfg[TILE]),
          .fuse_tile_dead         (bus.fuse_tile_dead[TILE]),
          .fuse_link_dead         (bus.fuse_link_dead[TILE]),
          .fuse_neighbor_dead     (bus.fuse_neighbor_dead[TILE]),
          .fuse_neighbor_link_dead(bus.fuse_neighbor_link_dead[TILE]),
          .soft_link_dead         (bus.soft_link_dead[TILE]),
          .fault_map              (bus.fault_map[TILE]),
          .router_dead            (bus.router_dead[TILE]),
          .events                 (bus.events[TILE]),
          .link_dead              (bus.link_dead[TILE]),
          .slot_spares_free       (),
          .slot_retired           (),
          .slot_port_failed       (),
          .vc_depths              (),
          .link_rx_valid          (link_rx_valid),
          .link_rx_word           (link_rx_word),
          .link_tx_valid          (link_tx_valid[TILE]),
          .link_tx_word           (link_tx_word[TILE]),
          .inject                 (inject),
          .inject_credit          (inject_credit),
          .eject                  (eject),
          .eject_credit           (eject_credit)
      );

      // Show the allocator's grants
      for (genvar p = 0; p < NUM_PORTS; p++) begin : g_grant
        assign bus.va_grant[TILE][p] = u_router.ovc[p].va_valid;
        assign bus.st_grant[TILE][p] = u_router.ovc[p].st_valid ?
            NUM_PORTS'(1) << u_router.ovc[p].st_in_port : '0;
      end

      // Trace the switch contexts of every port
      for (genvar p = 0; p < NUM_PORTS; p++) begin : g_trace_port
        for (genvar k = 0; k < CONTEXTS; k++) begin : g_trace_context
          head_t head;
          assign head = u_router.u_probe.context_head[p][k];

          always @(posedge clk) begin
            if (bus.rst_n === 1'b1) begin
              tb_circuit_trace::context_step(
                  tb_circuit_trace::context_id(TILE, p * CONTEXTS + k),
                  int'(u_router.u_probe.g_switch[p].u_switch.g_context[k].u_context.state),
                  int'(head.src.y) * MESH_X + int'(head.src.x), head.ret,
                  u_router.u_probe.action_valid[p][k] === 1'b1, int'(u_router.u_probe.action_q));
            end
          end
        end
      end

      // Check the local outputs for unknowns
      logic eject_known;

      assign eject_known = !$isunknown(eject.valid) && (!eject.valid || !$isunknown(eject.sb));

      a_eject_known :
      assert property (@(posedge clk) disable iff (!bus.rst_n) eject_known)
      else $error("tile %0d: eject valid or sideband unknown", TILE);

      a_credit_known :
      assert property (@(posedge clk) disable iff (!bus.rst_n) !$isunknown(inject_credit.msg))
      else $error("tile %0d: inject credit unknown", TILE);
    end
  end

`define LNC_CREDIT_ROUTER(y, x) g_row[y].g_col[x].u_router
`define LNC_CREDIT_CLK clk
`define LNC_CREDIT_RST_N bus.rst_n
`define LNC_CREDIT_NVC (NUM_CLASSES * (NUM_VC + NUM_RVC))
`include "lnc_credit_links.svh"
`undef LNC_CREDIT_ROUTER
`undef LNC_CREDIT_CLK
`undef LNC_CREDIT_RST_N
`undef LNC_CREDIT_NVC

  tb_circuit_env env;

  // Sample outputs at the edge and drive inputs half a cycle later
  always @(posedge clk) if (env != null) env.sample_outputs();
  always @(negedge clk) if (env != null) env.drive_inputs();

  initial begin
    string test;
    string name;
    tb_circuit_config cfg;

    if (!$value$plusargs("test=%s", test)) test = "smoke";
    if (!$value$plusargs("name=%s", name)) name = {"circuit_", test};
    cfg = new(MESH_X, MESH_Y, FLIT_W, NUM_VC, NUM_RVC, VC_DEPTH, RVC_DEPTH);
    env = new(cfg, bus, name);
    env.run(test);
    $finish;
  end
endmodule
