// Mesh testbench

`ifndef TB_MESH_X
`define TB_MESH_X 4
`endif
`ifndef TB_MESH_Y
`define TB_MESH_Y 4
`endif
`ifndef TB_MESH_FLIT_W
`define TB_MESH_FLIT_W lnc_pkg::FLIT_W_DEFAULT
`endif
`ifndef TB_MESH_NUM_VC
`define TB_MESH_NUM_VC lnc_pkg::NUM_VC_DEFAULT
`endif
`ifndef TB_MESH_NUM_RVC
`define TB_MESH_NUM_RVC lnc_pkg::NUM_RVC_DEFAULT
`endif
`ifndef TB_MESH_VC_DEPTH
`define TB_MESH_VC_DEPTH lnc_pkg::VC_DEPTH_DEFAULT
`endif
`ifndef TB_MESH_RVC_DEPTH
`define TB_MESH_RVC_DEPTH lnc_pkg::RVC_DEPTH_DEFAULT
`endif

module tb_mesh #(
    parameter int unsigned MESH_X = `TB_MESH_X,
    parameter int unsigned MESH_Y = `TB_MESH_Y,
    parameter int unsigned FLIT_W = `TB_MESH_FLIT_W,
    parameter int unsigned NUM_VC = `TB_MESH_NUM_VC,
    parameter int unsigned NUM_RVC = `TB_MESH_NUM_RVC,
    parameter int unsigned VC_DEPTH = `TB_MESH_VC_DEPTH,
    parameter int unsigned RVC_DEPTH = `TB_MESH_RVC_DEPTH
);
  import lnc_pkg::*;
  import tb_mesh_pkg::*;

  localparam int unsigned TILES = MESH_X * MESH_Y;
  localparam int unsigned LINK_W = link_word_w(FLIT_W);

  tb_mesh_if bus ();

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  assign bus.clk   = clk;
  assign bus.rst_n = rst_n;

  // Router outputs by tile
  logic [3:0] link_tx_valid[TILES];
  logic [3:0][LINK_W-1:0] link_tx_word[TILES];
  logic [3:0] link_dead[TILES];
  logic [3:0] mesh_edge[TILES];
  router_events_t events[TILES];

  for (genvar y = 0; y < MESH_Y; y++) begin : g_row
    for (genvar x = 0; x < MESH_X; x++) begin : g_col
      localparam int unsigned TILE = y * MESH_X + x;
      localparam logic [3:0] INTERIOR = {x > 0, y < MESH_Y - 1, x < MESH_X - 1, y > 0};

      lnc_flit_if #(.FLIT_W(FLIT_W)) inject ();
      lnc_credit_if inject_credit ();
      lnc_flit_if #(.FLIT_W(FLIT_W)) eject ();
      lnc_credit_if eject_credit ();
      logic [3:0] link_rx_valid;
      logic [3:0][LINK_W-1:0] link_rx_word;
      logic [3:0][3:0] neighbor_edge;
      coord_t tile;
      fault_map_t fault_map;
      logic router_dead;
      logic [NUM_PORTS-1:0][2:0] slot_spares_free;
      logic [NUM_PORTS-1:0][7:0] slot_retired;
      logic [NUM_PORTS-1:0] slot_port_failed;
      logic [NUM_PORTS-1:0][lnc_pkg::NUM_CLASSES*(NUM_VC+NUM_RVC)-1:0][DEPTH_W-1:0] vc_depths;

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

      // Fuse the mesh edge as dead links toward dead neighbors
      // A missing neighbor shows all four of its links dead, and a live one
      // shows its own edge links.
      assign mesh_edge[TILE] = ~INTERIOR;
      assign neighbor_edge[0] = (y > 0) ? mesh_edge[(y>0)?TILE-MESH_X : TILE] : 4'hf;
      assign neighbor_edge[1] = (x < MESH_X - 1) ? mesh_edge[(x<MESH_X-1)?TILE+1 : TILE] : 4'hf;
      assign neighbor_edge[2] = (y < MESH_Y - 1) ? mesh_edge[(y<MESH_Y-1)?TILE+MESH_X:TILE] : 4'hf;
      assign neighbor_edge[3] = (x > 0) ? mesh_edge[(x>0)?TILE-1 : TILE] : 4'hf;

      // Take each link from the neighbor's opposite port and idle the edges
      if (y > 0) begin : g_north
        assign link_rx_valid[0] = link_tx_valid[TILE-MESH_X][2];
        assign link_rx_word[0]  = link_tx_word[TILE-MESH_X][2];
      end else begin : g_north_edge
        assign link_rx_valid[0] = 1'b0;
        assign link_rx_word[0]  = '0;
      end
      if (x < MESH_X - 1) begin : g_east
        assign link_rx_valid[1] = link_tx_valid[TILE+1][3];
        assign link_rx_word[1]  = link_tx_word[TILE+1][3];
      end else begin : g_east_edge
        assign link_rx_valid[1] = 1'b0;
        assign link_rx_word[1]  = '0;
      end
      if (y < MESH_Y - 1) begin : g_south
        assign link_rx_valid[2] = link_tx_valid[TILE+MESH_X][0];
        assign link_rx_word[2]  = link_tx_word[TILE+MESH_X][0];
      end else begin : g_south_edge
        assign link_rx_valid[2] = 1'b0;
        assign link_rx_word[2]  = '0;
      end
      if (x > 0) begin : g_west
        assign link_rx_valid[3] = link_tx_valid[TILE-1][1];
        assign link_rx_word[3]  = link_tx_word[TILE-1][1];
      end else begin : g_west_edge
        assign link_rx_valid[3] = 1'b0;
        assign link_rx_word[3]  = '0;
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
          .rst_n                  (rst_n),
          .tile                   (tile),
          .cfg                    (MESH_CFG_RESET),
          .fuse_tile_dead         (1'b0),
          .fuse_link_dead         (~INTERIOR),
          .fuse_neighbor_dead     (~INTERIOR),
          .fuse_neighbor_link_dead(neighbor_edge),
          .soft_link_dead         (4'b0),
          .fault_map              (fault_map),
          .router_dead            (router_dead),
          .events                 (events[TILE]),
          .link_dead              (link_dead[TILE]),
          .slot_spares_free       (slot_spares_free),
          .slot_retired           (slot_retired),
          .slot_port_failed       (slot_port_failed),
          .vc_depths              (vc_depths),
          .link_rx_valid          (link_rx_valid),
          .link_rx_word           (link_rx_word),
          .link_tx_valid          (link_tx_valid[TILE]),
          .link_tx_word           (link_tx_word[TILE]),
          .inject                 (inject),
          .inject_credit          (inject_credit),
          .eject                  (eject),
          .eject_credit           (eject_credit)
      );

      // Check that no link dies and no slot fails in a fault-free mesh
      logic [3:0] link_errors;
      logic [NUM_PORTS-1:0] slot_errors;
      logic eject_known;

      assign link_errors = (events[TILE].crc_error | events[TILE].replay |
                            events[TILE].link_died | link_dead[TILE]) & INTERIOR;
      assign slot_errors = events[TILE].corrected | events[TILE].poisoned |
          events[TILE].port_failed | events[TILE].slot_retired;
      assign eject_known = !$isunknown(eject.valid) && (!eject.valid || !$isunknown(eject.sb));

      a_links_clean :
      assert property (@(posedge clk) disable iff (!rst_n) link_errors == '0)
      else $error("tile %0d: interior link error, events %p", TILE, events[TILE]);

      a_slots_clean :
      assert property (@(posedge clk) disable iff (!rst_n) slot_errors == '0)
      else $error("tile %0d: slot error events %p", TILE, events[TILE]);

      a_eject_known :
      assert property (@(posedge clk) disable iff (!rst_n) eject_known)
      else $error("tile %0d: eject valid or sideband unknown", TILE);

      a_credit_known :
      assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(inject_credit.msg))
      else $error("tile %0d: inject credit unknown", TILE);
    end
  end

  tb_mesh_env env;

  // Sample outputs at the edge and drive inputs half a cycle later
  always @(posedge clk) if (env != null) env.sample_outputs();
  always @(negedge clk) if (env != null) env.drive_inputs();

  initial begin
    string test;
    string name;
    string loads;
    int unsigned packets;
    int unsigned warmup;
    int unsigned window;
    int unsigned paths;
    tb_mesh_config cfg;

    if (!$value$plusargs("test=%s", test)) test = "smoke";
    if (!$value$plusargs("name=%s", name)) name = {"mesh_", test};
    if (!$value$plusargs("packets=%d", packets)) packets = 400;
    if (!$value$plusargs("warmup=%d", warmup)) warmup = 1000;
    if (!$value$plusargs("window=%d", window)) window = 2000;
    if (!$value$plusargs("loads=%s", loads)) loads = "100,200,300,400,500";
    if (!$value$plusargs("paths=%d", paths)) paths = 5;

    // Idle inputs, then reset
    for (int unsigned t = 0; t < MAX_TILES; t++) begin
      bus.inject_valid[t] = 1'b0;
      bus.inject_sb[t] = '0;
      bus.inject_data[t] = '0;
      bus.eject_credit[t] = '0;
    end
    cfg = new(MESH_X, MESH_Y, FLIT_W, NUM_VC, NUM_RVC, VC_DEPTH, RVC_DEPTH);
    env = new(cfg, bus, name);
    repeat (10) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    repeat (32) @(posedge clk);
    env.running = 1;
    $display("[%0d] %s: out of reset", env.cycle, name);

    case (test)
      "smoke": env.run_smoke(packets);
      "zero_load": env.run_zero_load(paths);
      "throughput": env.run_throughput(warmup, window, loads);
      default: $fatal(1, "unknown test '%s'", test);
    endcase

    if (tb_mesh_log::errors != 0) begin
      $display("FAIL %s", name);
      $fatal(1, "%s: %0d errors", name, tb_mesh_log::errors);
    end
    $display("PASS %s", name);
    $finish;
  end
endmodule
