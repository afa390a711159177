// Fault manager checker

module lnc_fmgr_chk #(
    parameter int unsigned NOTICE_CYCLES = 32,
    parameter int unsigned MESH_X = lnc_pkg::MESH_DIM_MAX,
    parameter int unsigned MESH_Y = lnc_pkg::MESH_DIM_MAX
) (
    input logic                                              clk,
    input logic                                              rst_n,
    input lnc_pkg::coord_t                                   tile,
    input logic                                              fuse_tile_dead,
    input logic                [                        3:0] fuse_link_dead,
    input logic                [                        3:0] soft_link_dead,
    input logic                [                        3:0] link_dead,
    input logic                [     lnc_pkg::NUM_PORTS-1:0] port_failed,
    input logic                [                        3:0] force_dead,
    input lnc_pkg::circ_msg_t  [lnc_pkg::NUM_MESH_PORTS-1:0] rx_msg,
    input lnc_pkg::circ_msg_t  [lnc_pkg::NUM_MESH_PORTS-1:0] tx_msg,
    input logic                [lnc_pkg::NUM_MESH_PORTS-1:0] tx_ready,
    input lnc_pkg::fault_map_t                               map,
    input logic                                              changed,
    input logic                                              router_dead,
    input logic                [                        3:0] link_died,
    input lnc_pkg::fstate_t    [          MESH_X*MESH_Y-1:0] records,
    input lnc_pkg::fstate_t    [lnc_pkg::NUM_MESH_PORTS-1:0] neighbor_records,
    input lnc_pkg::tile_set_t                                reach,
    input logic                                              reach_busy
);
  import lnc_pkg::*;

  logic running;
  fstate_t own_state;

  // Skip the first cycle out of reset, where $past sees the reset values
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  always_comb begin
    own_state = '0;
    own_state.router_dead = router_dead;
    own_state.link_dead = map.own_dead | {NUM_MESH_PORTS{router_dead}};
  end

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {map, changed, router_dead, link_died, force_dead}
  ))
  else $error("unknown fault manager output");

  a_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) running |-> ((map & $past(
      map
  )) == $past(
      map
  )) && (router_dead || !$past(
      router_dead
  )) && ((force_dead & $past(
      force_dead
  )) == $past(
      force_dead
  )))
  else $error("a dead link or router came back before reset");

  a_changed :
  assert property (@(posedge clk) disable iff (!rst_n) running |-> changed == (map != $past(map)))
  else $error("changed %0b does not match the map change", changed);

  a_link_died :
  assert property (@(posedge clk) disable iff (!rst_n)
      running |-> link_died == (map.own_dead & ~$past(
      map.own_dead
  )))
  else $error("link_died %b does not match the new own deaths", link_died);

  a_fused :
  assert property (@(posedge clk) disable iff (!rst_n) !running |->
      ((force_dead & fuse_link_dead) == fuse_link_dead) && (router_dead == fuse_tile_dead)
      && (!fuse_tile_dead || (&map.own_dead && &force_dead)))
  else $error("fuses not applied after reset");

  a_edge :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((tile.x != '0) || map.own_dead[3]) && ((tile.y != '0) || map.own_dead[0]))
  else $error("edge port of tile (%0d, %0d) is not dead", tile.x, tile.y);

  a_local_pool :
  assert property (@(posedge clk) disable iff (!rst_n) port_failed[PORT_LOCAL] |=> router_dead)
  else $error("failed local pool did not kill the router");

  a_router_kill :
  assert property (@(posedge clk) disable iff (!rst_n)
      router_dead [* (NOTICE_CYCLES + 2)] |-> &force_dead)
  else $error("dead router still has a live link");

  a_rx_ops :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_msg[0].op inside {CIRC_NONE, CIRC_FSTATE} && rx_msg[1].op inside {CIRC_NONE, CIRC_FSTATE}
      && rx_msg[2].op inside {CIRC_NONE, CIRC_FSTATE}
      && rx_msg[3].op inside {CIRC_NONE, CIRC_FSTATE})
  else $error("circuit message other than FSTATE reached the fault manager");

  for (genvar m = 0; m < NUM_MESH_PORTS; m++) begin : g_link
    fstate_msg_t received;
    fstate_msg_t sent;
    fstate_t info;
    fstate_t info_q;
    logic received_q;
    logic from_neighbor;
    logic neighbor_exists;
    coord_t there;

    assign received = fstate_msg_t'(rx_msg[m]);
    assign sent = fstate_msg_t'(tx_msg[m]);
    assign from_neighbor = received.router == neighbor(tile, port_e'(m + 1));
    assign info = from_neighbor ? received.state : '0;

    a_own_dead :
    assert property (@(posedge clk) disable iff (!rst_n) link_dead[m] |=> map.own_dead[m])
    else $error("link %0d died and is not in the map", m);

    a_force :
    assert property (@(posedge clk) disable iff (!rst_n)
        soft_link_dead[m] || port_failed[m+1] |=> force_dead[m] && map.own_dead[m])
    else $error("link %0d not forced dead for FAULT_SET or a failed pool", m);

    a_force_mapped :
    assert property (@(posedge clk) disable iff (!rst_n) force_dead[m] |-> map.own_dead[m])
    else $error("link %0d forced dead but live in the map", m);

    // Register the received record for the next cycle's check
    // The copy is a register, because in Verilator 5.052 every generate block
    // shares one copy of a $past or |=> operand that names only the block's
    // own signals.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        received_q <= 1'b0;
        info_q <= '0;
      end else begin
        received_q <= received.op == CIRC_FSTATE;
        info_q <= info;
      end
    end

    a_received :
    assert property (@(posedge clk) disable iff (!rst_n) received_q |->
        ((map.neighbor_dead[m] & info_q.link_dead) == info_q.link_dead)
        && (map.neighbor_router_dead[m] || !info_q.router_dead)
        && (map.own_dead[m] || !(info_q.link_dead[m^2] || info_q.router_dead)))
    else $error("fault state from neighbor %0d not entered in the map", m);

    a_tx_current :
    assert property (@(posedge clk) disable iff (!rst_n)
        tx_msg[m].op != CIRC_NONE && sent.router == tile |-> tx_msg[m].op == CIRC_FSTATE
        && sent.state == own_state && sent.reserved == '0)
    else $error("fault state sent on link %0d is not the current state", m);

    a_tx_on_change :
    assert property (@(posedge clk) disable iff (!rst_n) running && (own_state != $past(
        own_state
    )) && !map.own_dead[m] |-> tx_msg[m].op == CIRC_FSTATE && sent.router == tile)
    else $error("own state changed and no message toward link %0d", m);

    a_tx_known :
    assert property (@(posedge clk) disable iff (!rst_n)
        tx_msg[m].op != CIRC_NONE && sent.router != tile |-> tx_msg[m].op == CIRC_FSTATE
        && sent.reserved == '0 && sent.router.x < MESH_X && sent.router.y < MESH_Y
        && (records[int'(sent.router.y)*MESH_X+int'(sent.router.x)] & sent.state) == sent.state)
    else $error("record sent on link %0d holds a death this router does not know", m);

    if (m == 0) begin : g_north
      assign neighbor_exists = tile.y != '0;
    end else if (m == 1) begin : g_east
      assign neighbor_exists = int'(tile.x) + 1 < int'(MESH_X);
    end else if (m == 2) begin : g_south
      assign neighbor_exists = int'(tile.y) + 1 < int'(MESH_Y);
    end else begin : g_west
      assign neighbor_exists = tile.x != '0;
    end

    assign there = neighbor(tile, port_e'(m + 1));

    a_neighbor_copy :
    assert property (@(posedge clk) disable iff (!rst_n) neighbor_exists |->
        neighbor_records[m] == records[int'(there.y)*MESH_X+int'(there.x)])
    else $error("copy of neighbor %0d differs from its record", m);

    a_tx_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        (tx_msg[m].op != CIRC_NONE) && !tx_ready[m] |=> (tx_msg[m].op != CIRC_NONE)
        || map.own_dead[m])
    else $error("fault-state message on link %0d withdrawn before it was taken", m);
  end

  // Reach set
  a_records_sticky :
  assert property (@(posedge clk) disable iff (!rst_n)
      running |-> (records & $past(records)) == $past(records))
  else $error("a record lost a death before reset");

  a_own_reach :
  assert property (@(posedge clk) disable iff (!rst_n)
      tile.x < MESH_X && tile.y < MESH_Y |-> reach[{tile.y, tile.x}])
  else $error("own tile missing from the reach set");

  a_reach_shrinks :
  assert property (@(posedge clk) disable iff (!rst_n)
      running |-> (reach & $past(reach)) == reach)
  else $error("the reach set gained a tile");

  // A settled set holds every tile that a live link joins to it
  for (genvar y = 0; y < MESH_Y; y++) begin : g_reach_y
    for (genvar x = 0; x < MESH_X; x++) begin : g_reach_x
      localparam int unsigned HERE = y * MESH_X + x;
      logic live_east;
      logic live_south;

      if (x + 1 < MESH_X) begin : g_east
        assign live_east = !records[HERE].router_dead && !records[HERE].link_dead[1]
            && !records[HERE+1].router_dead && !records[HERE+1].link_dead[3];
      end else begin : g_east_edge
        assign live_east = 1'b0;
      end

      if (y + 1 < MESH_Y) begin : g_south
        assign live_south = !records[HERE].router_dead && !records[HERE].link_dead[2]
            && !records[HERE+MESH_X].router_dead && !records[HERE+MESH_X].link_dead[0];
      end else begin : g_south_edge
        assign live_south = 1'b0;
      end

      a_reach_closed :
      assert property (@(posedge clk) disable iff (!rst_n)
          !reach_busy && live_east |-> reach[{4'(y), 4'(x)}] == reach[{4'(y), 4'(x + 1)}])
      else $error("reach set not closed across the east link of (%0d, %0d)", x, y);

      a_reach_closed_south :
      assert property (@(posedge clk) disable iff (!rst_n)
          !reach_busy && live_south |-> reach[{4'(y), 4'(x)}] == reach[{4'(y + 1), 4'(x)}])
      else $error("reach set not closed across the south link of (%0d, %0d)", x, y);
    end
  end

endmodule
