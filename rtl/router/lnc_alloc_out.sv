// Allocator output stage of one port

module lnc_alloc_out #(
    parameter int unsigned NUM_VC = lnc_pkg::NUM_VC_DEFAULT,
    parameter int unsigned NUM_RVC = lnc_pkg::NUM_RVC_DEFAULT,
    localparam int unsigned NVC = lnc_pkg::NUM_CLASSES * (NUM_VC + NUM_RVC),
    localparam int unsigned GROUPS = 4,
    localparam int unsigned GROUP_W = 2,
    localparam int unsigned PRIO_W = 2
) (
    input logic clk,
    input logic rst_n,

    // Output unit and a waiting probe flit
    lnc_ovc_if.allocator ovc,
    input logic probe_send,
    input logic port_dead,

    // Free VC of every group
    output logic [GROUPS-1:0] cand_valid,
    output logic [GROUPS-1:0] cand_credit,
    output logic [GROUPS-1:0][lnc_pkg::VC_W-1:0] cand_vc,
    output logic [GROUPS-1:0][NVC-1:0] cand_hot,

    // VC allocation requests of the input ports
    input logic [lnc_pkg::NUM_PORTS-1:0][GROUPS-1:0] va_req,
    input logic [lnc_pkg::NUM_PORTS-1:0][GROUPS-1:0][PRIO_W-1:0] va_prio,
    output logic [lnc_pkg::NUM_PORTS-1:0][GROUPS-1:0] va_grant,

    // Switch requests of the input ports
    input logic [lnc_pkg::NUM_PORTS-1:0] sa_req,
    input logic [lnc_pkg::NUM_PORTS-1:0][PRIO_W-1:0] sa_prio,
    input logic [lnc_pkg::NUM_PORTS-1:0] sa_spec,
    input logic [lnc_pkg::NUM_PORTS-1:0] sa_tail,
    input logic [lnc_pkg::NUM_PORTS-1:0][lnc_pkg::VC_W-1:0] sa_vc,
    input logic [lnc_pkg::NUM_PORTS-1:0][NVC-1:0] sa_vc_hot,
    input logic [lnc_pkg::NUM_PORTS-1:0][GROUPS-1:0] same_winner,
    input logic nonspec_any,
    output logic [lnc_pkg::NUM_PORTS-1:0] st_grant,

    // The same VC grants, one-hot, for the output unit's late decode
    output logic [NVC-1:0] va_vc_hot,
    output logic [NVC-1:0] st_vc_hot
);
  import lnc_pkg::*;

  logic [GROUPS-1:0][NVC-1:0] group_free;
  logic [GROUPS-1:0][NVC-1:0] group_ready;
  logic [GROUPS-1:0][NVC-1:0] group_offer;
  logic [GROUP_W-1:0] granted_group;
  logic [NUM_PORTS-1:0] sa_eligible;
  logic [NUM_PORTS-1:0] sa_grant;
  logic [NUM_PORTS-1:0] spec_ok;
  logic switch_ready;

  // Find a free VC in every group, preferring one with credit
  // Recovery VCs belong to the probe unit and are never offered here.
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    logic [NVC-1:0] members;

    for (genvar v = 0; v < NVC; v++) begin : g_member
      assign members[v] = !vc_is_recovery(
          VC_W'(v), NUM_VC, NUM_RVC
      ) && {vc_class(
          VC_W'(v), NUM_VC, NUM_RVC
      ), 1'b0} == GROUP_W'(g);
    end

    assign group_free[g]  = ovc.vc_free & members;
    assign group_ready[g] = group_free[g] & ovc.credit_ok;
    assign group_offer[g] = (group_ready[g] != '0) ? group_ready[g] : group_free[g];
    assign cand_valid[g]  = group_free[g] != '0;
    assign cand_credit[g] = group_ready[g] != '0;
    assign cand_vc[g]     = lowest_vc(vc_set_t'(group_offer[g]));
    assign cand_hot[g]    = NVC'(lowest_vc_bit(vc_set_t'(group_offer[g])));
  end

  // Arbitrate among input ports for a VC of every group
  // Each group keeps its own pointer, so grants in a group whose VCs free up
  // often do not pass over a head that waits for a VC of a scarce group.
  logic [GROUPS-1:0][NUM_PORTS-1:0] group_req;
  logic [GROUPS-1:0][NUM_PORTS-1:0] group_grant;
  logic [GROUPS-1:0][NUM_PORTS-1:0][PRIO_W-1:0] group_req_prio;
  logic [GROUPS-1:0][PRIO_W-1:0] group_prio;
  logic [NUM_PORTS-1:0] va_port_grant;
  logic [GROUPS-1:0] group_valid;
  logic [GROUPS-1:0] group_win;

  for (genvar g = 0; g < GROUPS; g++) begin : g_va_group
    for (genvar i = 0; i < NUM_PORTS; i++) begin : g_port
      assign group_req[g][i] = va_req[i][g];
      assign group_req_prio[g][i] = va_prio[i][g];
      assign va_grant[i][g] = group_win[g] && group_grant[g][i];
    end

    lnc_prio_rr_arb #(
        .N      (NUM_PORTS),
        .CLASS_W(PRIO_W)
    ) u_va_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (group_req[g]),
        .req_class  (group_req_prio[g]),
        .advance    (group_win[g]),
        .grant      (group_grant[g]),
        .grant_class(group_prio[g])
    );

    assign group_valid[g] = group_req[g] != '0;
  end

  // Pick one group per cycle
  lnc_prio_rr_arb #(
      .N      (GROUPS),
      .CLASS_W(PRIO_W)
  ) u_group_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (group_valid),
      .req_class  (group_prio),
      .advance    (1'b1),
      .grant      (group_win),
      .grant_class()
  );

  always_comb begin
    granted_group = '0;
    va_port_grant = '0;
    spec_ok = '0;
    for (int g = 0; g < GROUPS; g++) begin
      granted_group |= group_win[g] ? GROUP_W'(g) : '0;
      for (int i = 0; i < NUM_PORTS; i++) begin
        va_port_grant[i] |= va_grant[i][g];
        spec_ok[i] |= va_grant[i][g] && same_winner[i][g];
      end
    end
  end

  assign ovc.va_valid = va_port_grant != '0;
  assign ovc.va_vc = cand_vc[granted_group];

  always_comb begin
    va_vc_hot = '0;
    for (int g = 0; g < GROUPS; g++) begin
      va_vc_hot |= group_win[g] ? cand_hot[g] : '0;
    end
  end

  // Mask speculative requests while any non-speculative one is waiting
  // The mask uses requests of every input VC, not grants, so it is formed in
  // parallel with input arbitration.
  assign sa_eligible  = sa_req & ~(sa_spec &{NUM_PORTS{nonspec_any}});

  // Leave the grant free for a waiting probe flit
  // The probe goes out in the output register's next cycle, so it waits at
  // most for the link to be ready and never for the inputs.
  assign switch_ready = ovc.port_ready && !probe_send && !port_dead;

  lnc_prio_rr_arb #(
      .N      (NUM_PORTS),
      .CLASS_W(PRIO_W)
  ) u_sa_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (sa_eligible),
      .req_class  (sa_prio),
      .advance    (switch_ready),
      .grant      (sa_grant),
      .grant_class()
  );

  // Keep a speculative grant only if the same head won a VC
  // Port readiness is applied last because it comes from the link's replay
  // state and reaches the allocator late.
  assign st_grant = sa_grant & (~sa_spec | spec_ok) & {NUM_PORTS{switch_ready}};

  always_comb begin
    logic [PORT_W-1:0] in_port_bits;
    in_port_bits = '0;
    st_vc_hot = '0;
    ovc.st_vc = '0;
    ovc.st_tail = 1'b0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      in_port_bits |= st_grant[i] ? PORT_W'(i) : '0;
      ovc.st_vc |= st_grant[i] ? (sa_spec[i] ? ovc.va_vc : sa_vc[i]) : '0;
      st_vc_hot |= st_grant[i] ? (sa_spec[i] ? va_vc_hot : sa_vc_hot[i]) : '0;
      ovc.st_tail |= st_grant[i] && sa_tail[i];
    end
    ovc.st_in_port = port_e'(in_port_bits);
  end

  assign ovc.st_valid = st_grant != '0;

endmodule
