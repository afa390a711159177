// Lookahead route computation

module lnc_route #(
    parameter int unsigned FLIT_W  = lnc_pkg::FLIT_W_DEFAULT,
    parameter int unsigned NUM_VC  = lnc_pkg::NUM_VC_DEFAULT,
    parameter int unsigned NUM_RVC = lnc_pkg::NUM_RVC_DEFAULT
) (
    input  logic             clk,
    input  logic             rst_n,
    input  lnc_pkg::coord_t  tile,
           lnc_fault_if.sink faults,
           lnc_flit_if.rx    in,
           lnc_flit_if.tx    out,
    output lnc_pkg::port_e   route_port,
    output logic             route_switch
);
  import lnc_pkg::*;

  localparam int unsigned AGE_MAX = (1 << AGE_W) - 1;

  head_t head;
  head_t next_head;
  logic is_head;
  logic on_recovery;
  logic [1:0] here_index;
  logic here_mesh;
  logic here_dead;
  port_e [NUM_MESH_PORTS-1:0] ahead_port;
  logic [NUM_MESH_PORTS-1:0] ahead_dead;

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

  // Pass the flit on
  assign out.valid = in.valid;
  assign out.sb = in.sb;
  if (FLIT_W > HEAD_W) begin : g_wide
    assign out.data[FLIT_W-1:HEAD_W] = in.data[FLIT_W-1:HEAD_W];
  end
  assign out.data[HEAD_W-1:0] = is_head ? HEAD_W'(next_head) : in.data[HEAD_W-1:0];

  // Switch data heads whose port is dead here
  // Probes and circuit data on recovery VCs follow their reservations, so only
  // normal-VC data and notice heads can enter circuit mode.
  assign route_port = head.la_port;
  assign route_switch = in.valid && is_head && !on_recovery && (head.ptype != PKT_PROBE)
      && (here_dead || (here_mesh && head.fault_ahead));

endmodule
