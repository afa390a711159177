// Lookahead route computation

module lnc_route #(
    parameter int unsigned FLIT_W = lnc_pkg::FLIT_W_DEFAULT,
    parameter int unsigned NUM_VC = lnc_pkg::NUM_VC_DEFAULT,
    parameter int unsigned NUM_RVC = lnc_pkg::NUM_RVC_DEFAULT,
    localparam int unsigned NVC = lnc_pkg::NUM_CLASSES * (NUM_VC + NUM_RVC)
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  lnc_pkg::coord_t                tile,
           lnc_fault_if.sink               faults,
           lnc_flit_if.rx                  in,
           lnc_flit_if.tx                  out,
    output lnc_pkg::port_e                 route_port,
    output logic                           route_switch,
           lnc_probe_in_if.route           circuit,
    input  logic                 [NVC-1:0] vc_room,
    input  logic                           link_dead
);
  import lnc_pkg::*;

  localparam int unsigned AGE_MAX = (1 << AGE_W) - 1;

  head_t head;
  head_t next_head;
  logic is_head;
  logic on_recovery;
  logic is_probe;
  logic write_valid;
  logic [1:0] here_index;
  logic here_mesh;
  logic here_dead;
  port_e [NUM_MESH_PORTS-1:0] ahead_port;
  logic [NUM_MESH_PORTS-1:0] ahead_dead;

  // Open packets and synthesized tails
  logic [NVC-1:0] open_q;
  logic [NVC-1:0] close_ready;
  logic [NVC-1:0] close_pick;
  logic close_valid;
  logic [VC_W-1:0] close_vc;

  assign head = head_t'(in.data[HEAD_W-1:0]);
  assign is_head = in.sb.kind[0];
  assign on_recovery = vc_is_recovery(in.sb.vc, NUM_VC, NUM_RVC);

  // Route from every neighbor in parallel
  // The port for the next router is computed for all four directions at once
  // and selected by la_port afterwards to keep the header rewrite shallow.
  for (genvar m = 0; m < NUM_MESH_PORTS; m++) begin : g_ahead
    coord_t next_tile;
    logic [1:0] ahead_index;

    assign next_tile = neighbor(tile, mesh_port(2'(m)));
    assign ahead_port[m] = xy_port(next_tile, head.dst);
    assign ahead_index = mesh_index(ahead_port[m]);
    assign ahead_dead[m] = (ahead_port[m] != PORT_LOCAL) && faults.map.neighbor_dead[m][ahead_index];
  end

  // Check the output port here
  assign here_mesh = head.la_port != PORT_LOCAL;
  assign here_index = mesh_index(head.la_port);
  assign here_dead = here_mesh && (faults.map.own_dead[here_index]
                                   || faults.map.neighbor_router_dead[here_index]);

  // Rewrite the head for the next router
  always_comb begin
    next_head = head;
    next_head.age = (head.age == AGE_W'(AGE_MAX)) ? head.age : head.age + 1'b1;
    if (here_mesh) begin
      next_head.la_port = ahead_port[here_index];
      next_head.fault_ahead = ahead_dead[here_index];
    end else begin
      next_head.la_port = PORT_LOCAL;
      next_head.fault_ahead = 1'b0;
    end
  end

  // Take probes out of the buffer path
  assign is_probe = in.valid && in.sb.kind == FLIT_SINGLE && on_recovery && head.ptype == PKT_PROBE;
  assign circuit.arrive_valid = is_probe;
  assign circuit.arrive_vc = in.sb.vc;
  assign circuit.arrive_head = head;

  assign write_valid = in.valid && !is_probe;

  // Pick one open VC with room once the link is dead
  // The link delivers nothing once it is dead, so the write port is free for
  // the synthesized tails. Each VC is closed once, so the registered room flag
  // of a VC is never used twice.
  assign close_ready = open_q & vc_room & {NVC{link_dead && !in.valid}};
  assign close_pick = close_ready & (~close_ready + NVC'(1));
  assign close_valid = close_ready != '0;

  always_comb begin
    close_vc = '0;
    for (int v = 0; v < NVC; v++) close_vc |= close_pick[v] ? VC_W'(v) : '0;
  end

  // Track packets whose head was written and whose tail was not
  for (genvar v = 0; v < NVC; v++) begin : g_open
    logic written;

    assign written = write_valid && in.sb.vc == VC_W'(v);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        open_q[v] <= 1'b0;
      end else if (close_pick[v]) begin
        open_q[v] <= 1'b0;
      end else if (written) begin
        open_q[v] <= in.sb.kind == FLIT_HEAD ? 1'b1 : in.sb.kind == FLIT_TAIL ? 1'b0 : open_q[v];
      end
    end
  end

  // Pass the flit on, or write a poisoned tail
  always_comb begin
    out.valid = write_valid || close_valid;
    out.sb = in.sb;
    out.data = in.data;
    if (is_head) out.data[HEAD_W-1:0] = HEAD_W'(next_head);
    if (close_valid) begin
      out.sb.kind = FLIT_TAIL;
      out.sb.vc = close_vc;
      out.sb.poison = 1'b1;
      out.data = {FLIT_W{1'b0}};
    end
  end

  // Switch data heads whose port is dead here
  // Probes and circuit data on recovery VCs follow their reservations, so only
  // normal-VC data and notice heads can enter circuit mode.
  assign route_port = head.la_port;
  assign route_switch = write_valid && is_head && !on_recovery && (head.ptype != PKT_PROBE)
      && (here_dead || (here_mesh && head.fault_ahead));

endmodule
