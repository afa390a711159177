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

    // Input VC fronts and their circuit control
    lnc_ivc_if.allocator ivc,
    lnc_probe_in_if.allocator circuit,
    input logic [NVC-1:0] hold,

    // Output ports that are dead now, and links that have stopped taking flits
    input logic [lnc_pkg::NUM_PORTS-1:0] port_dead,
    input logic [lnc_pkg::NUM_PORTS-1:0] link_dead,

    // Output unit state
    input logic [lnc_pkg::NUM_PORTS-1:0][NVC-1:0] credit_ok,
    input logic [lnc_pkg::NUM_PORTS-1:0][GROUPS-1:0] cand_valid,
    input logic [lnc_pkg::NUM_PORTS-1:0][GROUPS-1:0] cand_credit,

    // VC allocation requests toward every output
    output logic [lnc_pkg::NUM_PORTS-1:0][GROUPS-1:0] va_valid,
    output logic [lnc_pkg::NUM_PORTS-1:0][GROUPS-1:0][PRIO_W-1:0] va_prio,
    input logic [lnc_pkg::NUM_PORTS-1:0][GROUPS-1:0] va_granted,
    input logic [lnc_pkg::NUM_PORTS-1:0][GROUPS-1:0][lnc_pkg::VC_W-1:0] cand_vc,
    input logic [lnc_pkg::NUM_PORTS-1:0][GROUPS-1:0][NVC-1:0] cand_hot,

    // Switch allocation request toward one output
    output logic [lnc_pkg::NUM_PORTS-1:0] sa_req_to,
    output logic [PRIO_W-1:0] sa_prio,
    output logic sa_spec,
    output logic sa_tail,
    output logic [lnc_pkg::VC_W-1:0] sa_vc,
    output logic [NVC-1:0] sa_vc_hot,
    output logic [lnc_pkg::NUM_PORTS-1:0][GROUPS-1:0] same_winner,
    output logic [lnc_pkg::NUM_PORTS-1:0] nonspec_any,
    input logic sa_granted,

    // Output VCs given back by heads that return to route computation
    output logic [lnc_pkg::NUM_PORTS-1:0][NVC-1:0] release_hot,

    // Age steps that the head read for stage 3 gained while waiting
    output logic [lnc_pkg::AGE_W-1:0] read_age
);
  import lnc_pkg::*;

  // Class 1 normal VCs, the group of every notice
  localparam logic [GROUP_W-1:0] NOTICE_GROUP = 2'b10;

  // Output ports behind a link
  localparam logic [NUM_PORTS-1:0] LINK_PORTS = ~(NUM_PORTS'(1) << PORT_LOCAL);

  // Head read toward a link, waiting for the link to take it
  typedef struct packed {
    logic valid;
    logic [VC_W-1:0] vc;
    logic [NUM_PORTS-1:0] port_hot;
    logic single;
  } kept_read_t;

  // The same head in the cycle of its verdict
  typedef struct packed {
    logic valid;
    logic [VC_W-1:0] vc;
    logic [NUM_PORTS-1:0] port_hot;
  } kept_verdict_t;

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
  logic [NUM_PORTS-1:0][GROUPS-1:0][NVC-1:0] va_req_to;
  logic [NUM_PORTS-1:0][GROUPS-1:0][NVC-1:0] va_grant;
  logic [NVC-1:0] va_won;
  logic [NVC-1:0][VC_W-1:0] offer_vc;
  logic [NVC-1:0][NVC-1:0] offer_hot;
  logic [NVC-1:0] sa_grant;
  logic [NUM_PORTS-1:0][NVC-1:0] nonspec_at;
  logic [VC_W-1:0] read_vc;

  // Circuit state of every VC
  logic [NVC-1:0] normal;
  logic [NVC-1:0] head_dead;
  logic [NVC-1:0] active_dead;
  logic [NVC-1:0] won_q;
  logic [NVC-1:0] head_waits;
  logic [NVC-1:0] reroute;
  logic [NVC-1:0] switch_now;
  logic [NVC-1:0] switch_front_q;
  logic [NVC-1:0] sinking;
  logic [NVC-1:0] discard_q;
  logic [NVC-1:0] drop_mode;
  logic [NVC-1:0] drop_req;
  logic [NVC-1:0] tail_out;
  logic [NVC-1:0][NUM_PORTS-1:0] bind_hot;
  logic [NVC-1:0][NUM_PORTS-1:0] request_hot;
  logic [NVC-1:0][GROUP_W-1:0] request_group;
  logic drop_won;
  logic switch_read;
  logic [NVC-1:0] read_pop;

  // Reads kept for the verdict of their output link
  logic [NVC-1:0][NUM_PORTS-1:0] route_hot;
  logic [NVC-1:0] keep_head;
  logic [NVC-1:0] keep_after;
  logic [NVC-1:0] keeping;
  logic [NVC-1:0] read_keep;
  logic [NVC-1:0] settle;
  logic [NVC-1:0] recall;
  logic [NVC-1:0] late_block;
  logic [NVC-1:0] front_head;
  logic [NVC-1:0] front_tail;
  vc_set_t recall_padded;
  logic refused;
  kept_read_t kept_first_q;
  kept_verdict_t kept_second_q;
  kept_read_t kept_read;

  // Waiting time of every front head
  logic [NVC-1:0][AGE_WAIT_W-1:0] wait_q;
  logic [NVC-1:0][AGE_W-1:0] wait_steps_q;
  logic [VC_SET_W-1:0][AGE_W-1:0] wait_steps_padded;
  logic [AGE_W-1:0] read_age_q;

  // Probe requests, registered at the port
  logic peek_q;
  logic [VC_W-1:0] peek_vc_q;
  logic peek_grant;
  vc_set_t front_valid_padded;
  logic [NVC-1:0] notice_q;
  logic [NUM_PORTS-1:0] notice_hot_q;
  logic notice_sent;

  // Turn the output state around to index it by group or VC
  logic [GROUPS-1:0][NUM_PORTS-1:0] cand_valid_by_group;
  logic [GROUPS-1:0][NUM_PORTS-1:0] cand_credit_by_group;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_turn
    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      assign cand_valid_by_group[g][p]  = cand_valid[p][g];
      assign cand_credit_by_group[g][p] = cand_credit[p][g];
    end
  end

  // Form requests of every VC
  // A notice replaces the head's own route by a class 1 normal VC at the
  // notice port, and the notice flit frees its output VC as a tail does.
  for (genvar v = 0; v < NVC; v++) begin : g_request
    port_e head_port;
    logic [NUM_PORTS-1:0] head_onehot;
    logic [NUM_PORTS-1:0] credit_at;

    assign group[v] = {
      vc_class(VC_W'(v), NUM_VC, NUM_RVC), vc_is_recovery(VC_W'(v), NUM_VC, NUM_RVC)
    };
    assign normal[v] = !vc_is_recovery(VC_W'(v), NUM_VC, NUM_RVC);
    assign head_port = ivc.front_port[v];
    assign port_known[v] = head_port < PORT_W'(NUM_PORTS);

    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
      assign head_onehot[p] = head_port == port_e'(p);
      assign bind_hot[v][p] = circuit.bind_port[v] == port_e'(p);
      assign credit_at[p] = (out_vc_hot[v] & credit_ok[p]) != '0;
      assign nonspec_at[p][v] = nonspec_req[v] && out_port_hot[v][p];
      for (genvar g = 0; g < GROUPS; g++) begin : g_group
        assign va_req_to[p][g][v] = va_req[v] && request_hot[v][p]
            && request_group[v] == GROUP_W'(g);
      end
      assign sa_req_port[p][v] = active[v] ? out_port_hot[v][p] : request_hot[v][p];
    end

    assign request_hot[v] = notice_q[v] ? notice_hot_q : head_onehot;
    assign route_hot[v] = active[v] ? out_port_hot[v] : request_hot[v];
    assign request_group[v] = notice_q[v] ? NOTICE_GROUP : group[v];
    assign head_dead[v] = (head_onehot & port_dead) != '0;
    assign active_dead[v] = (out_port_hot[v] & port_dead) != '0;

    // Reroute a head whose won VC leads to a dead port
    // The head is still at the front, so no flit of its packet has left, and
    // it returns to route computation and switches to a circuit here.
    assign head_waits[v] = won_q[v] && ivc.front_valid[v] && ivc.front_kind[v][0];
    assign reroute[v] = active[v] && active_dead[v] && head_waits[v] && !hold[v];

    // Switching heads wait for the probe unit
    assign switch_now[v] = ivc.front_valid[v] && ivc.front_kind[v][0] && normal[v] && !active[v]
        && !sinking[v] && !discard_q[v] && (ivc.front_switch[v] || head_dead[v]);

    // Drop reads: a sunk packet, a discarded VC, or a worm cut by a dead port
    assign drop_mode[v] = sinking[v] || discard_q[v]
        || (active[v] && active_dead[v] && !hold[v] && !head_waits[v]);
    assign drop_req[v] = ivc.front_valid[v] && drop_mode[v];

    assign waiting[v] = ivc.front_valid[v] && ivc.front_kind[v][0] && normal[v] && !active[v]
        && !sinking[v] && !discard_q[v] && !recall[v]
        && (notice_q[v] ? (notice_hot_q & port_dead) == '0
        : (!ivc.front_switch[v] && !head_dead[v] && port_known[v]));
    assign va_req[v] = waiting[v] && ((request_hot[v] & cand_valid_by_group[request_group[v]]) != '0);
    assign spec_req[v] = waiting[v]
        && ((request_hot[v] & cand_credit_by_group[request_group[v]]) != '0);
    assign nonspec_req[v] = ivc.front_valid[v] && active[v] && !drop_mode[v] && !active_dead[v]
        && ((out_port_hot[v] & credit_at) != '0);
    assign sa_req[v] = (((spec_req[v] || nonspec_req[v]) && !late_block[v]) || drop_req[v])
        && !peek_q && !recall[v];
    assign tail_out[v] = ivc.front_kind[v][1] || (notice_q[v] && !drop_mode[v]);
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_nonspec
    assign nonspec_any[p] = nonspec_at[p] != '0;
  end

  // Keep heads read toward a link until the link takes them
  // A head read in cycle t reaches its link in t + 2, and the link's dead
  // flag in that cycle tells whether it was taken. Every read of the same VC
  // before that verdict is kept too, so a refused head comes back with the
  // flits read behind it. Only heads that won their route by VC allocation
  // are kept, because circuits keep their own copies.
  for (genvar v = 0; v < NVC; v++) begin : g_keep
    assign front_head[v] = ivc.front_kind[v][0];
    assign front_tail[v] = ivc.front_kind[v][1];
    assign keep_head[v] = front_head[v] && !notice_q[v] && !hold[v] && !drop_req[v]
        && (active[v] ? won_q[v] : normal[v]) && ((route_hot[v] & LINK_PORTS) != '0);
    assign keep_after[v] = kept_first_q.valid && (kept_first_q.vc == VC_W'(v));
    assign keeping[v] = keep_after[v] || (kept_second_q.valid && (kept_second_q.vc == VC_W'(v)));
    assign read_keep[v] = (keep_head[v] || keep_after[v]) && !hold[v];
    assign settle[v] = kept_second_q.valid && (kept_second_q.vc == VC_W'(v)) && !refused;
    assign recall[v] = kept_second_q.valid && (kept_second_q.vc == VC_W'(v)) && refused;

    // Hold back a new head behind a kept single-flit packet
    // A recall would bring it back after it had left on another port, so it
    // waits one cycle unless it takes the same link.
    assign late_block[v] = keep_after[v] && kept_first_q.single
        && (kept_first_q.port_hot != '0) && (route_hot[v] != kept_first_q.port_hot);
  end

  assign refused = (kept_second_q.port_hot & link_dead) != '0;

  // Record the kept head read in this cycle
  always_comb begin
    kept_read = '0;
    kept_read.valid = switch_read && ((sa_grant & read_keep & front_head) != '0);
    kept_read.vc = read_vc;
    kept_read.port_hot = ((sa_grant & keep_head) != '0) ? (sa_req_to & LINK_PORTS) : '0;
    kept_read.single = (sa_grant & front_tail) != '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kept_first_q  <= '0;
      kept_second_q <= '0;
    end else begin
      kept_first_q <= kept_read;
      kept_second_q.valid <= kept_first_q.valid
          && !(recall != '0 && kept_first_q.vc == kept_second_q.vc);
      kept_second_q.vc <= kept_first_q.vc;
      kept_second_q.port_hot <= kept_first_q.port_hot;
    end
  end

  assign ivc.read_keep = read_keep;
  assign ivc.keep_settle = settle;
  assign ivc.keep_recall = recall;

  // Give back the output VCs of rerouted and recalled heads
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      release_hot[p] = '0;
      for (int v = 0; v < NVC; v++) begin
        release_hot[p] |= ((reroute[v] || (recall[v] && active[v])) && out_port_hot[v][p])
            ? out_vc_hot[v] : '0;
      end
    end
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
          .clk        (clk),
          .rst_n      (rst_n),
          .req        (va_req_to[p][g]),
          .req_class  (ivc.front_prio),
          .advance    (va_granted[p][g]),
          .grant      (va_grant[p][g]),
          .grant_class(va_prio[p][g])
      );

      assign va_valid[p][g] = va_req_to[p][g] != '0;
      assign same_winner[p][g] = (va_grant[p][g] & sa_grant) != '0;
    end
  end

  // Collect VC grants by input VC
  always_comb begin
    va_won = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int g = 0; g < GROUPS; g++) begin
        for (int v = 0; v < NVC; v++) begin
          va_won[v] |= va_granted[p][g] && va_grant[p][g][v];
        end
      end
    end
  end

  // Arbitrate among VCs for the switch and for drop reads
  // A speculative winner moves the pointer even when it fails, so a head that
  // keeps losing VC allocation cannot hold back body flits of other VCs. A drop
  // read competes like a switch request, so a discarded VC cannot starve the
  // other VCs of the port.
  lnc_prio_rr_arb #(
      .N      (NVC),
      .CLASS_W(PRIO_W)
  ) u_sa_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (sa_req),
      .req_class  (ivc.front_prio),
      .advance    (sa_granted || sa_spec || drop_won),
      .grant      (sa_grant),
      .grant_class(sa_prio)
  );

  // Select the switch winner's fields
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_sa_port
    assign sa_req_to[p] = (sa_grant & sa_req_port[p] & ~drop_req) != '0;
  end

  always_comb begin
    sa_spec = 1'b0;
    sa_tail = 1'b0;
    sa_vc = '0;
    sa_vc_hot = '0;
    read_vc = '0;
    for (int v = 0; v < NVC; v++) begin
      sa_vc_hot |= sa_grant[v] ? out_vc_hot[v] : '0;
      sa_spec |= sa_grant[v] && !active[v] && !drop_req[v];
      sa_tail |= sa_grant[v] && tail_out[v];
      sa_vc |= sa_grant[v] ? out_vc[v] : '0;
      read_vc |= sa_grant[v] ? VC_W'(v) : '0;
    end
  end

  assign drop_won = (sa_grant & drop_req) != '0;

  // Pad the fronts to every VC number, so no select passes their end
  assign front_valid_padded = vc_set_t'(ivc.front_valid);

  // Read the winner, a drop or a peek
  // A waiting peek masks every switch request of the port, so it is served in
  // the cycle after it is registered and cannot starve.
  assign recall_padded = vc_set_t'(recall);
  assign peek_grant = peek_q && front_valid_padded[peek_vc_q] && !recall_padded[peek_vc_q];
  assign ivc.read_valid = sa_granted || drop_won || peek_grant;
  assign ivc.read_vc = peek_q ? peek_vc_q : read_vc;
  assign circuit.peek_grant = peek_grant;

  assign switch_read = sa_granted || drop_won;
  assign notice_sent = sa_granted && ((sa_grant & notice_q) != '0);
  assign circuit.notice_sent = notice_sent;

  always_comb begin
    for (int v = 0; v < NVC; v++) read_pop[v] = switch_read && sa_grant[v];
  end

  // Register the probe unit's requests
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      peek_q <= 1'b0;
      peek_vc_q <= '0;
      notice_q <= '0;
      notice_hot_q <= '0;
      discard_q <= '0;
    end else begin
      peek_q <= circuit.peek_valid && !peek_grant;
      peek_vc_q <= circuit.peek_vc;
      for (int v = 0; v < NVC; v++) begin
        notice_q[v] <= circuit.notice_valid && circuit.notice_vc == VC_W'(v) && !notice_sent;
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        notice_hot_q[p] <= circuit.notice_port == port_e'(p);
      end
      discard_q <= circuit.discard;
    end
  end

  // Show heads that must switch
  // The flag is formed from the state after the edge, so that it falls in the
  // cycle after a bind, a sink or a notice grant.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      switch_front_q <= '0;
    end else begin
      switch_front_q <= switch_now & ~circuit.bind_load & ~circuit.sink_packet & ~va_won
          & ~read_pop & ~keeping;
    end
  end

  assign circuit.switch_front = switch_front_q;

  // Count the waiting time of every front head
  // A head gains one age step per 2**AGE_WAIT_W cycles at the front, as the
  // input unit counts for its priority class. Every read starts a new front
  // and a rewind returns an old one, so both start the count again.
  for (genvar v = 0; v < NVC; v++) begin : g_wait
    logic counting;

    assign counting = ivc.front_valid[v] && ivc.front_kind[v][0];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        wait_q[v] <= '0;
        wait_steps_q[v] <= '0;
      end else if (read_pop[v] || circuit.rewind[v] || recall[v]) begin
        wait_q[v] <= '0;
        wait_steps_q[v] <= '0;
      end else if (counting) begin
        wait_q[v] <= wait_q[v] + 1'b1;
        if ((wait_q[v] == '1) && (wait_steps_q[v] != '1)) begin
          wait_steps_q[v] <= wait_steps_q[v] + 1'b1;
        end
      end
    end
  end

  // Pad the step counts to every VC number, so no select passes their end
  always_comb begin
    wait_steps_padded = '0;
    for (int v = 0; v < NVC; v++) wait_steps_padded[v] = wait_steps_q[v];
  end

  // Send the steps of the VC read
  // Only a head of a switch read reaches an output, so the steps go with
  // every read and the late grant does not gate them.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_age_q <= '0;
    end else begin
      read_age_q <= wait_steps_padded[read_vc];
    end
  end

  assign read_age = read_age_q;

  // Find the VC that each head would be given
  // An output offers one VC per group, so the VC a head wins is known before
  // the grant.
  always_comb begin
    for (int v = 0; v < NVC; v++) begin
      offer_vc[v]  = '0;
      offer_hot[v] = '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        offer_vc[v] |= request_hot[v][p] ? cand_vc[p][request_group[v]] : '0;
        offer_hot[v] |= request_hot[v][p] ? cand_hot[p][request_group[v]] : '0;
      end
    end
  end

  // Load route state at a head or a bind, clear it after the tail
  // An idle VC loads its offered route in every cycle, so the late VC grant
  // only sets the active bit.
  for (genvar v = 0; v < NVC; v++) begin : g_state
    logic tail_read;

    assign tail_read = read_pop[v] && tail_out[v];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        active[v] <= 1'b0;
      end else if (circuit.rewind[v] || recall[v] || discard_q[v] || reroute[v]) begin
        active[v] <= 1'b0;
      end else if (circuit.bind_load[v]) begin
        active[v] <= 1'b1;
      end else if (tail_read) begin
        active[v] <= 1'b0;
      end else if (va_won[v]) begin
        active[v] <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        out_vc[v] <= '0;
        out_port_hot[v] <= '0;
        out_vc_hot[v] <= '0;
      end else if (circuit.bind_load[v]) begin
        out_vc[v] <= circuit.bind_vc[v];
        out_port_hot[v] <= bind_hot[v];
        out_vc_hot[v] <= NVC'(1) << circuit.bind_vc[v];
      end else if (!active[v]) begin
        out_vc[v] <= offer_vc[v];
        out_port_hot[v] <= request_hot[v];
        out_vc_hot[v] <= offer_hot[v];
      end
    end

    // Mark routes won by VC allocation, which a reroute may give back
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        won_q[v] <= 1'b0;
      end else if (circuit.bind_load[v]) begin
        won_q[v] <= 1'b0;
      end else if (va_won[v]) begin
        won_q[v] <= 1'b1;
      end
    end

    // Sink a packet through its tail
    // A notice sent for a multi-flit head leaves the rest of its packet here.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        sinking[v] <= 1'b0;
      end else if (circuit.sink_packet[v]) begin
        sinking[v] <= 1'b1;
      end else if (notice_sent && sa_grant[v]) begin
        sinking[v] <= !ivc.front_kind[v][1];
      end else if (tail_read) begin
        sinking[v] <= 1'b0;
      end
    end
  end

endmodule
