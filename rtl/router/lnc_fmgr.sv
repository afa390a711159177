// Router fault manager

module lnc_fmgr #(
    parameter int unsigned MESH_X = lnc_pkg::MESH_DIM_MAX,
    parameter int unsigned MESH_Y = lnc_pkg::MESH_DIM_MAX
) (
    input logic clk,
    input logic rst_n,
    input lnc_pkg::coord_t tile,
    input logic fuse_tile_dead,
    input logic [3:0] fuse_link_dead,
    input logic [3:0] fuse_neighbor_dead,
    input logic [3:0][3:0] fuse_neighbor_link_dead,
    input logic [3:0] soft_link_dead,
    input logic [3:0] link_dead,
    input logic [lnc_pkg::NUM_PORTS-1:0] port_failed,
    output logic [3:0] force_dead,
    lnc_circ_if.rx rx_fstate[lnc_pkg::NUM_MESH_PORTS],
    lnc_circ_if.tx tx_fstate[lnc_pkg::NUM_MESH_PORTS],
    lnc_fault_if.source faults,
    output logic router_dead,
    output logic [3:0] link_died
);
  import lnc_pkg::*;

  localparam int unsigned NOTICE_CYCLES = 32;
  localparam int unsigned NOTICE_W = $clog2(NOTICE_CYCLES + 1);
  localparam int unsigned ROUTERS = MESH_X * MESH_Y;
  localparam int unsigned INDEX_W = ROUTERS > 1 ? $clog2(ROUTERS) : 1;

  typedef logic [NUM_MESH_PORTS-1:0] links_t;
  typedef fstate_t [ROUTERS-1:0] records_t;
  typedef logic [ROUTERS-1:0] routers_t;

  fault_map_t fuse_map;
  fault_map_t map_q;
  fault_map_t map_next;
  fstate_t own_state;
  fstate_t own_state_q;
  links_t force_next;
  links_t force_q;
  links_t reported;
  links_t pending_q;
  links_t taken;
  logic router_dead_q;
  logic router_dead_next;
  logic [NOTICE_W-1:0] notice_timer;
  logic kill_all;
  fstate_msg_t [NUM_MESH_PORTS-1:0] rx_msg;
  circ_msg_t [NUM_MESH_PORTS-1:0] tx_msg;
  links_t tx_ready;
  links_t received_valid;

  // Records of every router, and what is still to be sent on each link
  records_t static_records;
  records_t reset_records;
  records_t records_q;
  records_t records_merged;
  records_t records;
  routers_t record_changed;
  routers_t [NUM_MESH_PORTS-1:0] dirty_q;
  routers_t [NUM_MESH_PORTS-1:0] dirty_next;
  logic records_changed_q;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic reach_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  lnc_pkg::coord_t tile_q;
  routers_t own_select;
  routers_t [NUM_MESH_PORTS-1:0] neighbor_select;
  fstate_t own_reset;
  fstate_t own_static;

  // Register the coordinate
  // It is a strap, so the copy is taken in every cycle, reset included, and
  // keeps the port's input delay off the record selects.
  always_ff @(posedge clk) begin
    tile_q <= tile;
  end
  links_t neighbor_valid;
  fstate_t [NUM_MESH_PORTS-1:0] neighbor_record;
  fstate_t [NUM_MESH_PORTS-1:0] neighbor_record_q;
  fstate_t [NUM_MESH_PORTS-1:0] neighbor_reset;

  // One forwarded record per link
  links_t forward_valid_q;
  logic [NUM_MESH_PORTS-1:0][INDEX_W-1:0] forward_index_q;
  fstate_t [NUM_MESH_PORTS-1:0] forward_state_q;
  links_t forward_taken;
  links_t forward_free;
  logic [NUM_MESH_PORTS-1:0][INDEX_W-1:0] forward_pick;
  routers_t [NUM_MESH_PORTS-1:0] forward_first;
  fstate_t [NUM_MESH_PORTS-1:0] forward_record;

  function automatic coord_t router_coord(int unsigned index);
    return coord_t'{y: COORD_W'(index / MESH_X), x: COORD_W'(index % MESH_X)};
  endfunction

  // Find the ports that have a neighbor
  always_comb begin
    neighbor_valid[0] = tile_q.y != '0;
    neighbor_valid[1] = int'(tile_q.x) + 1 < int'(MESH_X);
    neighbor_valid[2] = int'(tile_q.y) + 1 < int'(MESH_Y);
    neighbor_valid[3] = tile_q.x != '0;
  end

  // Decode the own and neighbor positions one-hot
  // The reset values take these instead of records chosen by index, because a
  // 256-way choice between the coordinate and pending_q missed the clock. A
  // router is the north neighbor when the own router lies one row below it, and
  // likewise for the other ports.
  for (genvar r = 0; r < ROUTERS; r++) begin : g_select
    localparam int unsigned ROW = r / MESH_X;
    localparam int unsigned COLUMN = r % MESH_X;

    assign own_select[r] = tile_q == router_coord(r);

    if (ROW + 1 < MESH_Y) begin : g_north
      assign neighbor_select[0][r] = own_select[r+MESH_X];
    end else begin : g_north_edge
      assign neighbor_select[0][r] = 1'b0;
    end

    if (COLUMN > 0) begin : g_east
      assign neighbor_select[1][r] = own_select[r-1];
    end else begin : g_east_edge
      assign neighbor_select[1][r] = 1'b0;
    end

    if (ROW > 0) begin : g_south
      assign neighbor_select[2][r] = own_select[r-MESH_X];
    end else begin : g_south_edge
      assign neighbor_select[2][r] = 1'b0;
    end

    if (COLUMN + 1 < MESH_X) begin : g_west
      assign neighbor_select[3][r] = own_select[r+1];
    end else begin : g_west_edge
      assign neighbor_select[3][r] = 1'b0;
    end
  end

  // Take the fault-state messages of every link
  for (genvar m = 0; m < NUM_MESH_PORTS; m++) begin : g_receive
    assign rx_fstate[m].ready = 1'b1;
    assign rx_msg[m] = fstate_msg_t'(rx_fstate[m].msg);
    assign received_valid[m] = rx_msg[m].op == CIRC_FSTATE;
  end

  // Kill the four links once the death notice has had time to leave
  // A router whose local pool failed announces its death first, because a
  // dead link carries no message and the neighbors would otherwise learn only
  // their own link's death, by heartbeat.
  assign kill_all = notice_timer == NOTICE_W'(NOTICE_CYCLES);
  assign router_dead_next = router_dead_q || port_failed[PORT_LOCAL];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      router_dead_q <= fuse_tile_dead;
      notice_timer  <= '0;
    end else begin
      router_dead_q <= router_dead_next;
      if (router_dead_q && !kill_all) begin
        notice_timer <= notice_timer + 1'b1;
      end
    end
  end

  // Build the map the fuses give
  always_comb begin
    fuse_map.own_dead = fuse_link_dead | {NUM_MESH_PORTS{fuse_tile_dead}};
    fuse_map.neighbor_router_dead = fuse_neighbor_dead;
    fuse_map.neighbor_dead = fuse_neighbor_link_dead;
  end

  // Mark the mesh edge in every record, which every router knows without a message
  always_comb begin
    for (int r = 0; r < int'(ROUTERS); r++) begin
      static_records[r] = '0;
      static_records[r].link_dead[0] = r / int'(MESH_X) == 0;
      static_records[r].link_dead[1] = r % int'(MESH_X) == int'(MESH_X) - 1;
      static_records[r].link_dead[2] = r / int'(MESH_X) == int'(MESH_Y) - 1;
      static_records[r].link_dead[3] = r % int'(MESH_X) == 0;
    end
  end

  // Start the records from the fuses of the router and its neighbors
  always_comb begin
    for (int r = 0; r < int'(ROUTERS); r++) begin
      reset_records[r] = static_records[r];
      for (int m = 0; m < NUM_MESH_PORTS; m++) begin
        if (neighbor_select[m][r]) begin
          reset_records[r].router_dead = fuse_neighbor_dead[m];
          reset_records[r].link_dead |= fuse_neighbor_link_dead[m]
              | {NUM_MESH_PORTS{fuse_neighbor_dead[m]}};
        end
      end
      if (own_select[r]) begin
        reset_records[r].router_dead = fuse_tile_dead;
        reset_records[r].link_dead |= fuse_map.own_dead;
      end
    end
  end

  // Build the own record at reset from the edge ports
  always_comb begin
    own_static = '0;
    own_static.link_dead = ~neighbor_valid;
    own_reset.router_dead = fuse_tile_dead;
    own_reset.link_dead = own_static.link_dead | fuse_map.own_dead;
  end

  // Merge received records into the copies
  // Records only add deaths until reset, so a merge is an OR and the flood ends.
  always_comb begin
    for (int r = 0; r < int'(ROUTERS); r++) begin
      records_merged[r] = records_q[r];
      for (int m = 0; m < NUM_MESH_PORTS; m++) begin
        if (received_valid[m] && rx_msg[m].router == router_coord(r)) begin
          records_merged[r] |= rx_msg[m].state;
        end
      end
    end
  end

  // Read the own record from the state last sent
  // The own entry of records_q is left unused, so that the late own state
  // loads one register and not a select in front of every record.
  always_comb begin
    for (int r = 0; r < int'(ROUTERS); r++) begin
      records[r] = own_select[r] ? own_state_q : records_q[r];
    end
  end

  // Merge the neighbors' records apart from the own one, which depends on them
  // Each neighbor's record is also kept in a register of its own, equal to its
  // entry in records_q, so that no choice by the coordinate lies on the path
  // from a received message to the own state.
  for (genvar m = 0; m < NUM_MESH_PORTS; m++) begin : g_record
    coord_t there;

    assign there = neighbor(tile_q, port_e'(m + 1));

    // Start from the neighbor's mesh edge and fuses
    always_comb begin
      neighbor_reset[m].router_dead  = fuse_neighbor_dead[m];
      neighbor_reset[m].link_dead[0] = there.y == '0;
      neighbor_reset[m].link_dead[1] = int'(there.x) == int'(MESH_X) - 1;
      neighbor_reset[m].link_dead[2] = int'(there.y) == int'(MESH_Y) - 1;
      neighbor_reset[m].link_dead[3] = there.x == '0;
      neighbor_reset[m].link_dead |= fuse_neighbor_link_dead[m]
          | {NUM_MESH_PORTS{fuse_neighbor_dead[m]}};
    end

    always_comb begin
      neighbor_record[m] = neighbor_record_q[m];
      for (int p = 0; p < NUM_MESH_PORTS; p++) begin
        if (received_valid[p] && rx_msg[p].router == there) begin
          neighbor_record[m] |= rx_msg[p].state;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        neighbor_record_q[m] <= neighbor_reset[m];
      end else begin
        neighbor_record_q[m] <= neighbor_record[m];
      end
    end

    // Kill the shared link when the neighbor reports it or itself dead
    assign reported[m] = neighbor_valid[m]
        && (neighbor_record[m].link_dead[m^2] || neighbor_record[m].router_dead);
  end

  // Force own links dead
  always_comb begin
    force_next = force_q | soft_link_dead | reported | {NUM_MESH_PORTS{kill_all}};
    for (int m = 0; m < NUM_MESH_PORTS; m++) begin
      force_next[m] = force_next[m] || port_failed[m+1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      force_q <= fuse_map.own_dead;
    end else begin
      force_q <= force_next;
    end
  end

  // Update the fault map
  always_comb begin
    map_next = map_q;
    map_next.own_dead = map_q.own_dead | link_dead | force_next;
    for (int m = 0; m < NUM_MESH_PORTS; m++) begin
      if (neighbor_valid[m]) begin
        map_next.neighbor_router_dead[m] = map_q.neighbor_router_dead[m]
            || neighbor_record[m].router_dead;
        map_next.neighbor_dead[m] = map_q.neighbor_dead[m] | neighbor_record[m].link_dead
            | {NUM_MESH_PORTS{neighbor_record[m].router_dead}};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      map_q <= fuse_map;
      faults.changed <= 1'b0;
      link_died <= '0;
    end else begin
      map_q <= map_next;
      faults.changed <= map_next != map_q;
      link_died <= map_next.own_dead & ~map_q.own_dead;
    end
  end

  assign faults.map = map_q;

  // Own state, sent to every live neighbor when it changes
  // A dying router reports its four links dead before it kills them.
  always_comb begin
    own_state = '0;
    own_state.router_dead = router_dead_next;
    own_state.link_dead = map_next.own_dead | {NUM_MESH_PORTS{own_state.router_dead}};
  end

  // Mark a changed record for every live link
  // A link whose message already carried the merged record needs no copy back.
  always_comb begin
    for (int r = 0; r < int'(ROUTERS); r++) begin
      record_changed[r] = !own_select[r] && records_merged[r] != records_q[r];
    end
    for (int m = 0; m < NUM_MESH_PORTS; m++) begin
      dirty_next[m] = dirty_q[m];
      if (forward_free[m]) dirty_next[m] = dirty_next[m] & ~forward_first[m];
      for (int r = 0; r < int'(ROUTERS); r++) begin
        if (record_changed[r] && !(received_valid[m] && rx_msg[m].router == router_coord(r)
            && (rx_msg[m].state | static_records[r]) == records_merged[r])) begin
          dirty_next[m][r] = 1'b1;
        end
      end

      // Clear the records pending on a dead link one cycle after its death
      // The valid flag of the forward register drops at once, so nothing is
      // sent, and the late death does not reach all 256 dirty bits.
      if (map_q.own_dead[m]) dirty_next[m] = '0;
    end
  end

  // Send the lowest changed record of each link, the own record first
  // The lowest bit is found with a prefix OR of log2(ROUTERS) levels and the
  // record selected by an AND-OR tree, because a priority chain over 256
  // records does not fit the mesh clock.
  for (genvar m = 0; m < NUM_MESH_PORTS; m++) begin : g_pick
    routers_t below;
    fstate_t pick_state;

    always_comb begin
      below = dirty_q[m] << 1;
      for (int step = 1; step < int'(ROUTERS); step = step * 2) begin
        below = below | (below << step);
      end
      forward_first[m] = dirty_q[m] & ~below;
    end

    always_comb begin
      forward_pick[m] = '0;
      pick_state = '0;
      for (int r = 0; r < int'(ROUTERS); r++) begin
        forward_pick[m] |= forward_first[m][r] ? INDEX_W'(r) : '0;
        pick_state |= forward_first[m][r] ? records_q[r] : '0;
      end
      forward_record[m] = pick_state;
    end

    assign forward_taken[m] = forward_valid_q[m] && !pending_q[m] && tx_ready[m];
    assign forward_free[m]  = !forward_valid_q[m] || forward_taken[m];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      records_q <= reset_records;
      records_changed_q <= 1'b0;
      for (int m = 0; m < NUM_MESH_PORTS; m++) begin
        for (int r = 0; r < int'(ROUTERS); r++) begin
          dirty_q[m][r] <= reset_records[r] != static_records[r] && !own_select[r]
              && !fuse_map.own_dead[m];
        end
      end
      forward_valid_q <= '0;
      forward_index_q <= '0;
      forward_state_q <= '0;
    end else begin
      records_q <= records_merged;
      records_changed_q <= (|record_changed) || (own_state != own_state_q);
      dirty_q <= dirty_next;

      // Load a free forward register even when no record is pending
      // The pick is then empty and the valid flag stays low. The test for a
      // pending record, an OR over 256 bits, so reaches only the valid flag and
      // not the enables of the whole register and the dirty bits.
      for (int m = 0; m < NUM_MESH_PORTS; m++) begin
        if (forward_free[m]) begin
          forward_index_q[m] <= forward_pick[m];
          forward_state_q[m] <= forward_record[m];
        end
        if (map_next.own_dead[m]) begin
          forward_valid_q[m] <= 1'b0;
        end else if (forward_free[m]) begin
          forward_valid_q[m] <= dirty_q[m] != '0;
        end
      end
    end
  end

  // Drive each link's message, own state ahead of forwarded records
  for (genvar m = 0; m < NUM_MESH_PORTS; m++) begin : g_send
    fstate_msg_t message;

    assign tx_ready[m] = tx_fstate[m].ready;
    assign taken[m] = pending_q[m] && tx_ready[m];

    always_comb begin
      message = '0;
      if (pending_q[m]) begin
        message.op = CIRC_FSTATE;
        message.router = tile_q;
        message.state = own_state_q;
      end else if (forward_valid_q[m]) begin
        message.op = CIRC_FSTATE;
        message.router = router_coord(int'(forward_index_q[m]));
        message.state = forward_state_q[m];
      end
    end

    assign tx_msg[m] = circ_msg_t'(message);
    assign tx_fstate[m].msg = tx_msg[m];
  end

  // Hold the state last sent
  // It starts from the fuses, and reset sends it only where a fuse is more
  // than the mesh edge, because the neighbors know their own fuses.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      own_state_q <= own_reset;
      for (int m = 0; m < NUM_MESH_PORTS; m++) begin
        pending_q[m] <= own_reset != own_static && !fuse_map.own_dead[m];
      end
    end else begin
      own_state_q <= own_state;
      pending_q <= ((pending_q & ~taken) | {NUM_MESH_PORTS{own_state != own_state_q}})
          & ~map_next.own_dead;
    end
  end

  // Find the reachable tiles
  lnc_reach #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y)
  ) u_reach (
      .clk    (clk),
      .rst_n  (rst_n),
      .tile   (tile_q),
      .records(records),
      .restart(records_changed_q),
      .reach  (faults.reach),
      .busy   (reach_busy)
  );

  assign force_dead  = force_q;
  assign router_dead = router_dead_q;

endmodule
