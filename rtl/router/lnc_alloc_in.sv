// Allocator input stage of one port

module lnc_alloc_in #(
    parameter int unsigned NUM_VC = lnc_pkg::NUM_VC_DEFAULT,
    parameter int unsigned NUM_RVC = lnc_pkg::NUM_RVC_DEFAULT,
    localparam int unsigned NVC = lnc_pkg::NUM_CLASSES * (NUM_VC + NUM_RVC),
    localparam int unsigned GROUPS = 4,
    localparam int unsigned GROUP_W = 2,
    localparam int unsigned PRIO_W = 2
) (
    input logic clk,
    input logic rst_n,

    // Input VC fronts
    lnc_ivc_if.allocator ivc,

    // Output unit state
    input logic [lnc_pkg::NUM_PORTS-1:0][NVC-1:0] credit_ok,
    input logic [lnc_pkg::NUM_PORTS-1:0][GROUPS-1:0] cand_valid,
    input logic [lnc_pkg::NUM_PORTS-1:0][GROUPS-1:0] cand_credit,

    // VC allocation requests toward every output
    output logic [lnc_pkg::NUM_PORTS-1:0][GROUPS-1:0] va_valid,
    output logic [lnc_pkg::NUM_PORTS-1:0][GROUPS-1:0][PRIO_W-1:0] va_prio,
    input logic [lnc_pkg::NUM_PORTS-1:0][GROUPS-1:0] va_granted,
    input logic [lnc_pkg::NUM_PORTS-1:0][lnc_pkg::VC_W-1:0] va_granted_vc,

    // Switch allocation request toward one output
    output logic [lnc_pkg::NUM_PORTS-1:0] sa_req_to,
    output logic [PRIO_W-1:0] sa_prio,
    output logic sa_spec,
    output logic sa_tail,
    output logic [lnc_pkg::VC_W-1:0] sa_vc,
    output logic [lnc_pkg::NUM_PORTS-1:0][GROUPS-1:0] same_winner,
    output logic [lnc_pkg::NUM_PORTS-1:0] nonspec_any,
    input logic sa_granted
);
  import lnc_pkg::*;

  // Per-VC route state
  // The output port and VC are also kept one-hot, so that the credit of a
  // waiting body flit is selected without a decoder in front of arbitration.
  logic [NVC-1:0] active;
  logic [NVC-1:0][VC_W-1:0] out_vc;
  logic [NVC-1:0][NUM_PORTS-1:0] out_port_hot;
  logic [NVC-1:0][NVC-1:0] out_vc_hot;

  logic [NVC-1:0][GROUP_W-1:0] group;
  logic [NVC-1:0] port_known;
  logic [NVC-1:0] waiting;
  logic [NVC-1:0] va_req;
  logic [NVC-1:0] spec_req;
  logic [NVC-1:0] nonspec_req;
  logic [NVC-1:0] sa_req;
  logic [NUM_PORTS-1:0][NVC-1:0] sa_req_port;
  logic [NVC-1:0][NUM_PORTS-1:0] head_hot;
  logic [NUM_PORTS-1:0][GROUPS-1:0][NVC-1:0] va_req_to;
  logic [NUM_PORTS-1:0][GROUPS-1:0][NVC-1:0] va_grant;
  logic [NVC-1:0] va_won;
  logic [NVC-1:0][VC_W-1:0] va_won_vc;
  logic [NVC-1:0] sa_grant;
  logic [NUM_PORTS-1:0][NVC-1:0] nonspec_at;
  logic [VC_W-1:0] read_vc;

  // Turn the output state around to index it by group or VC
  logic [GROUPS-1:0][NUM_PORTS-1:0] cand_valid_by_group;
  logic [GROUPS-1:0][NUM_PORTS-1:0] cand_credit_by_group;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_turn
    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      assign cand_valid_by_group[g][p]  = cand_valid[p][g];
      assign cand_credit_by_group[g][p] = cand_credit[p][g];
    end
  end

  // Pick the highest priority class present among requests
  function automatic logic [PRIO_W-1:0] top_prio(logic [NVC-1:0] req,
                                                 logic [NVC-1:0][PRIO_W-1:0] prio);
    logic [(1<<PRIO_W)-1:0] present;
    present = '0;
    for (int v = 0; v < NVC; v++) present[prio[v]] |= req[v];
    top_prio = '0;
    for (int c = 0; c < (1 << PRIO_W); c++) begin
      if (present[c]) top_prio = PRIO_W'(c);
    end
  endfunction

  // Form requests of every VC
  for (genvar v = 0; v < NVC; v++) begin : g_request
    port_e head_port;
    logic [NUM_PORTS-1:0] head_onehot;
    logic [NUM_PORTS-1:0] credit_at;

    assign group[v] = {
      vc_class(VC_W'(v), NUM_VC, NUM_RVC), vc_is_recovery(VC_W'(v), NUM_VC, NUM_RVC)
    };
    assign head_port = ivc.front_port[v];
    assign port_known[v] = head_port < PORT_W'(NUM_PORTS);

    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
      assign head_onehot[p] = head_port == port_e'(p);
      assign credit_at[p] = (out_vc_hot[v] & credit_ok[p]) != '0;
      assign nonspec_at[p][v] = nonspec_req[v] && out_port_hot[v][p];
      for (genvar g = 0; g < GROUPS; g++) begin : g_group
        assign va_req_to[p][g][v] = va_req[v] && head_onehot[p] && group[v] == GROUP_W'(g);
      end
      assign sa_req_port[p][v] = active[v] ? out_port_hot[v][p] : head_onehot[p];
    end

    assign head_hot[v] = head_onehot;

    assign waiting[v] = ivc.front_valid[v] && ivc.front_kind[v][0] && !active[v]
        && !ivc.front_switch[v] && port_known[v];
    assign va_req[v] = waiting[v] && ((head_onehot & cand_valid_by_group[group[v]]) != '0);
    assign spec_req[v] = waiting[v] && ((head_onehot & cand_credit_by_group[group[v]]) != '0);
    assign nonspec_req[v] = ivc.front_valid[v] && active[v]
        && ((out_port_hot[v] & credit_at) != '0);
    assign sa_req[v] = spec_req[v] || nonspec_req[v];
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_nonspec
    assign nonspec_any[p] = nonspec_at[p] != '0;
  end

  // Arbitrate among heads for a VC of every output and group
  // A head competes only with heads that want a VC of the same group at the
  // same output, so heads of another group cannot take its turn while a VC
  // of its own group is free.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_va
    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      lnc_prio_rr_arb #(
          .N      (NVC),
          .CLASS_W(PRIO_W)
      ) u_va_arb (
          .clk      (clk),
          .rst_n    (rst_n),
          .req      (va_req_to[p][g]),
          .req_class(ivc.front_prio),
          .advance  (va_granted[p][g]),
          .grant    (va_grant[p][g])
      );

      // The winner is always of the top class present, so its class is
      // known before the arbiter has picked it.
      assign va_prio[p][g] = top_prio(va_req_to[p][g], ivc.front_prio);
      assign va_valid[p][g] = va_req_to[p][g] != '0;
      assign same_winner[p][g] = (va_grant[p][g] & sa_grant) != '0;
    end
  end

  // Collect VC grants by input VC
  always_comb begin
    va_won = '0;
    va_won_vc = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int g = 0; g < GROUPS; g++) begin
        for (int v = 0; v < NVC; v++) begin
          va_won[v] |= va_granted[p][g] && va_grant[p][g][v];
          va_won_vc[v] |= (va_granted[p][g] && va_grant[p][g][v]) ? va_granted_vc[p] : '0;
        end
      end
    end
  end

  // Arbitrate among VCs for the switch
  // A speculative winner moves the pointer even when it fails, so a head that
  // keeps losing VC allocation cannot hold back body flits of other VCs.
  lnc_prio_rr_arb #(
      .N      (NVC),
      .CLASS_W(PRIO_W)
  ) u_sa_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (sa_req),
      .req_class(ivc.front_prio),
      .advance  (sa_granted || sa_spec),
      .grant    (sa_grant)
  );

  // Select the switch winner's fields
  assign sa_prio = top_prio(sa_req, ivc.front_prio);

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_sa_port
    assign sa_req_to[p] = (sa_grant & sa_req_port[p]) != '0;
  end

  always_comb begin
    sa_spec = 1'b0;
    sa_tail = 1'b0;
    sa_vc   = '0;
    read_vc = '0;
    for (int v = 0; v < NVC; v++) begin
      sa_spec |= sa_grant[v] && !active[v];
      sa_tail |= sa_grant[v] && ivc.front_kind[v][1];
      sa_vc |= sa_grant[v] ? out_vc[v] : '0;
      read_vc |= sa_grant[v] ? VC_W'(v) : '0;
    end
  end

  assign ivc.read_valid = sa_granted;
  assign ivc.read_vc = read_vc;

  // Load route state at a head, clear it after the tail
  for (genvar v = 0; v < NVC; v++) begin : g_state
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        active[v] <= 1'b0;
        out_vc[v] <= '0;
        out_port_hot[v] <= '0;
        out_vc_hot[v] <= '0;
      end else if (sa_granted && sa_grant[v] && ivc.front_kind[v][1]) begin
        active[v] <= 1'b0;
      end else if (va_won[v]) begin
        active[v] <= 1'b1;
        out_vc[v] <= va_won_vc[v];
        out_port_hot[v] <= head_hot[v];
        out_vc_hot[v] <= NVC'(1) << va_won_vc[v];
      end
    end
  end

endmodule
