// VC and switch allocator

module lnc_alloc #(
    parameter int unsigned NUM_VC = lnc_pkg::NUM_VC_DEFAULT,
    parameter int unsigned NUM_RVC = lnc_pkg::NUM_RVC_DEFAULT,
    localparam int unsigned NVC = lnc_pkg::NUM_CLASSES * (NUM_VC + NUM_RVC)
) (
    input logic clk,
    input logic rst_n,
    lnc_ivc_if.allocator ivc[lnc_pkg::NUM_PORTS],
    lnc_ovc_if.allocator ovc[lnc_pkg::NUM_PORTS],
    lnc_probe_in_if.allocator circuit[lnc_pkg::NUM_PORTS],
    input logic [lnc_pkg::NUM_PORTS-1:0][NVC-1:0] hold,
    input logic [lnc_pkg::NUM_PORTS-1:0] port_dead,
    input logic [lnc_pkg::NUM_PORTS-1:0] link_dead = '0,
    input logic [lnc_pkg::NUM_PORTS-1:0] probe_send,
    output logic [lnc_pkg::NUM_PORTS-1:0][lnc_pkg::AGE_W-1:0] read_age,
    output logic [lnc_pkg::NUM_PORTS-1:0][NVC-1:0] va_vc_hot,
    output logic [lnc_pkg::NUM_PORTS-1:0][NVC-1:0] st_vc_hot
);
  import lnc_pkg::*;

  localparam int unsigned GROUPS = 4;
  localparam int unsigned PRIO_W = 2;

  // Output unit state
  logic [NUM_PORTS-1:0][NVC-1:0] credit_ok;
  logic [NUM_PORTS-1:0][GROUPS-1:0] cand_valid;
  logic [NUM_PORTS-1:0][GROUPS-1:0] cand_credit;
  logic [NUM_PORTS-1:0][GROUPS-1:0][VC_W-1:0] cand_vc;
  logic [NUM_PORTS-1:0][GROUPS-1:0][NVC-1:0] cand_hot;

  // Requests by input port
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0][GROUPS-1:0] va_valid;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0][GROUPS-1:0][PRIO_W-1:0] va_prio;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0][GROUPS-1:0] va_granted;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] sa_req_to;
  logic [NUM_PORTS-1:0][PRIO_W-1:0] sa_prio;
  logic [NUM_PORTS-1:0] sa_spec;
  logic [NUM_PORTS-1:0] sa_tail;
  logic [NUM_PORTS-1:0][VC_W-1:0] sa_vc;
  logic [NUM_PORTS-1:0][NVC-1:0] sa_vc_hot;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0][GROUPS-1:0] same_winner;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] nonspec_any;
  logic [NUM_PORTS-1:0] sa_granted;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0][NVC-1:0] release_from;

  // Requests and grants by output port
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0][GROUPS-1:0] va_req_at;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0][GROUPS-1:0][PRIO_W-1:0] va_prio_at;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0][GROUPS-1:0] same_winner_at;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] sa_req_at;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0][GROUPS-1:0] va_grant_at;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] st_grant_at;
  logic [NUM_PORTS-1:0] nonspec_at;

  // Register the dead-port mask
  // Requests and route state see a death one cycle late, which keeps the mask
  // off the arbitration path. A head that wins a VC in that cycle is rerouted
  // in the next, because the switch grant takes the mask unregistered.
  logic [NUM_PORTS-1:0] port_dead_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port_dead_q <= '0;
    end else begin
      port_dead_q <= port_dead;
    end
  end

  // Input stages
  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_in
    lnc_alloc_in #(
        .NUM_VC (NUM_VC),
        .NUM_RVC(NUM_RVC)
    ) u_in (
        .clk        (clk),
        .rst_n      (rst_n),
        .ivc        (ivc[i]),
        .circuit    (circuit[i]),
        .hold       (hold[i]),
        .port_dead  (port_dead_q),
        .link_dead  (link_dead),
        .credit_ok  (credit_ok),
        .cand_valid (cand_valid),
        .cand_credit(cand_credit),
        .va_valid   (va_valid[i]),
        .va_prio    (va_prio[i]),
        .va_granted (va_granted[i]),
        .cand_vc    (cand_vc),
        .cand_hot   (cand_hot),
        .sa_req_to  (sa_req_to[i]),
        .sa_prio    (sa_prio[i]),
        .sa_spec    (sa_spec[i]),
        .sa_tail    (sa_tail[i]),
        .sa_vc      (sa_vc[i]),
        .sa_vc_hot  (sa_vc_hot[i]),
        .same_winner(same_winner[i]),
        .nonspec_any(nonspec_any[i]),
        .sa_granted (sa_granted[i]),
        .release_hot(release_from[i]),
        .read_age   (read_age[i])
    );
  end

  // Route requests to their output ports
  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_route
    logic [NUM_PORTS-1:0] nonspec_from;

    for (genvar i = 0; i < NUM_PORTS; i++) begin : g_from
      assign va_req_at[o][i] = va_valid[i][o];
      assign va_prio_at[o][i] = va_prio[i][o];
      assign same_winner_at[o][i] = same_winner[i][o];
      assign sa_req_at[o][i] = sa_req_to[i][o];
      assign nonspec_from[i] = nonspec_any[i][o];
    end

    assign nonspec_at[o] = nonspec_from != '0;
  end

  // Output stages
  // Switch grants toward a port stop as soon as the mask shows it dead, so no
  // flit is read for a link that will not take it. The mask is applied last,
  // as link readiness is.
  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_out
    logic [NVC-1:0] released;

    assign credit_ok[o] = ovc[o].credit_ok;

    always_comb begin
      released = '0;
      for (int i = 0; i < NUM_PORTS; i++) released |= release_from[i][o];
    end

    assign ovc[o].release_hot = released;

    lnc_alloc_out #(
        .NUM_VC (NUM_VC),
        .NUM_RVC(NUM_RVC)
    ) u_out (
        .clk        (clk),
        .rst_n      (rst_n),
        .ovc        (ovc[o]),
        .probe_send (probe_send[o]),
        .port_dead  (port_dead[o]),
        .cand_valid (cand_valid[o]),
        .cand_credit(cand_credit[o]),
        .cand_vc    (cand_vc[o]),
        .cand_hot   (cand_hot[o]),
        .va_req     (va_req_at[o]),
        .va_prio    (va_prio_at[o]),
        .va_grant   (va_grant_at[o]),
        .sa_req     (sa_req_at[o]),
        .sa_prio    (sa_prio),
        .sa_spec    (sa_spec),
        .sa_tail    (sa_tail),
        .sa_vc      (sa_vc),
        .sa_vc_hot  (sa_vc_hot),
        .same_winner(same_winner_at[o]),
        .nonspec_any(nonspec_at[o]),
        .st_grant   (st_grant_at[o]),
        .va_vc_hot  (va_vc_hot[o]),
        .st_vc_hot  (st_vc_hot[o])
    );
  end

  // Return grants to the input ports
  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_grant
    logic [NUM_PORTS-1:0][GROUPS-1:0] va_by;
    logic [NUM_PORTS-1:0] st_by;

    for (genvar o = 0; o < NUM_PORTS; o++) begin : g_by
      assign va_by[o] = va_grant_at[o][i];
      assign st_by[o] = st_grant_at[o][i];
    end

    assign va_granted[i] = va_by;
    assign sa_granted[i] = st_by != '0;
  end

endmodule
