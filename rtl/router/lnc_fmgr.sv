// Router fault manager

module lnc_fmgr (
    input logic clk,
    input logic rst_n,
    // Read by the bound checker only
    /* verilator lint_off UNUSEDSIGNAL */
    input lnc_pkg::coord_t tile,
    /* verilator lint_on UNUSEDSIGNAL */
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

  typedef logic [NUM_MESH_PORTS-1:0] links_t;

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
  fstate_t [NUM_MESH_PORTS-1:0] received;
  circ_msg_t [NUM_MESH_PORTS-1:0] rx_msg;
  circ_msg_t [NUM_MESH_PORTS-1:0] tx_msg;
  links_t tx_ready;
  logic [NUM_MESH_PORTS-1:0] received_valid;

  // Take the neighbors' fault-state messages
  for (genvar m = 0; m < NUM_MESH_PORTS; m++) begin : g_receive
    assign rx_fstate[m].ready = 1'b1;
    assign rx_msg[m] = rx_fstate[m].msg;
    assign received_valid[m] = rx_msg[m].op == CIRC_FSTATE;
    assign received[m] = fstate_t'(rx_msg[m].info);

    // Kill the shared link when the neighbor reports it or itself dead
    assign reported[m] = received_valid[m]
        && (received[m].link_dead[m^2] || received[m].router_dead);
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

  // Build the map the fuses give
  always_comb begin
    fuse_map.own_dead = fuse_link_dead | {NUM_MESH_PORTS{fuse_tile_dead}};
    fuse_map.neighbor_router_dead = fuse_neighbor_dead;
    fuse_map.neighbor_dead = fuse_neighbor_link_dead;
  end

  // Update the fault map
  // Deaths are never undone before reset, so every message only adds to the map.
  always_comb begin
    map_next = map_q;
    map_next.own_dead = map_q.own_dead | link_dead | force_next;
    for (int m = 0; m < NUM_MESH_PORTS; m++) begin
      if (received_valid[m]) begin
        map_next.neighbor_router_dead[m] = map_q.neighbor_router_dead[m] || received[m].router_dead;
        map_next.neighbor_dead[m] = map_q.neighbor_dead[m] | received[m].link_dead
            | {NUM_MESH_PORTS{received[m].router_dead}};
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

  // Send own state to every live neighbor when it changes
  // A dying router reports its four links dead before it kills them.
  always_comb begin
    own_state = '0;
    own_state.router_dead = router_dead_next;
    own_state.link_dead = map_next.own_dead | {NUM_MESH_PORTS{own_state.router_dead}};
  end

  for (genvar m = 0; m < NUM_MESH_PORTS; m++) begin : g_send
    assign tx_ready[m] = tx_fstate[m].ready;
    assign taken[m] = pending_q[m] && tx_ready[m];
    assign tx_fstate[m].msg = tx_msg[m];
    assign tx_msg[m] = pending_q[m] ?
        '{op: CIRC_FSTATE, info: CIRC_INFO_W'(own_state_q), default: '0} :
        '{op: CIRC_NONE, default: '0};
  end

  // Hold the state last sent
  // It starts from the fuses, which the neighbors know, so reset sends nothing.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      own_state_q <= '{router_dead: fuse_tile_dead, reserved: '0, link_dead: fuse_map.own_dead};
      pending_q   <= '0;
    end else begin
      own_state_q <= own_state;
      pending_q <= ((pending_q & ~taken) | {NUM_MESH_PORTS{own_state != own_state_q}})
          & ~map_next.own_dead;
    end
  end

  assign force_dead  = force_q;
  assign router_dead = router_dead_q;

endmodule
