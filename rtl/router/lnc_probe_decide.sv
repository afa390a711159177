// Decision of one probe pipeline step

module lnc_probe_decide #(
    parameter int unsigned NUM_VC = lnc_pkg::NUM_VC_DEFAULT,
    parameter int unsigned NUM_RVC = lnc_pkg::NUM_RVC_DEFAULT,
    localparam int unsigned NRV = lnc_pkg::NUM_CLASSES * NUM_RVC,
    localparam int unsigned NOVC = lnc_pkg::NUM_PORTS * NRV * lnc_probe_pkg::CIRCUIT_TAGS
) (
    input lnc_pkg::coord_t tile,
    input logic [3:0] dead,
    input logic [3:0] own_dead,
    input logic [3:0] neighbor_router_dead,
    input logic [3:0][3:0] neighbor_dead,

    // Event and the entries it names
    input lnc_probe_pkg::event_e kind,
    input logic is_switch,
    input logic [lnc_probe_pkg::REC_W-1:0] rec_index,
    // The view carries the identity and search fields of the record.
    /* verilator lint_off UNUSEDSIGNAL */
    input lnc_probe_pkg::rec_t rec_read,
    /* verilator lint_on UNUSEDSIGNAL */
    input lnc_probe_pkg::rec_t step_view,
    input logic ack_first,
    input logic [2:0] rec_port,
    input logic rec_class,
    input logic [lnc_pkg::VC_W-1:0] rec_vc,
    input logic rec_got,
    input logic rec_tail_out,
    input logic [lnc_probe_pkg::OVC_W-1:0] out_index,
    input logic [2:0] out_port,
    input logic [lnc_pkg::VC_W-1:0] out_vc,
    input logic out_flit_sent,
    input logic [2:0] ack_d,
    input lnc_pkg::circ_msg_t term,
    input logic cached,
    input logic [1:0] cached_index,
    input logic cached_cut,

    // Output VC tables
    input lnc_probe_pkg::ovc_t [NOVC-1:0] table_out,
    input logic [NOVC-1:0][2:0] table_port,
    input logic [NOVC-1:0][lnc_pkg::VC_W-1:0] table_vc,
    input logic [NOVC-1:0] credit_full,
    input logic [NOVC-1:0] tail_sent,
    input lnc_probe_pkg::claim_t [lnc_pkg::NUM_PORTS-1:0][lnc_pkg::NUM_CLASSES-1:0] claim,

    output lnc_probe_pkg::decision_t decision,
    output lnc_probe_pkg::protocol_error_t error
);
  import lnc_pkg::*;
  import lnc_probe_pkg::*;

  localparam int unsigned VC_INDEX_W = $clog2(NUM_RVC + 1);

  rec_t view;
  logic at_destination;
  logic search_step;
  ovc_t out_read;
  logic rec_out_valid;
  logic [REC_W-1:0] rec_out_src;
  logic rec_owns_out;
  logic out_owned;
  logic [2:0] rec_out_port;
  logic [VC_W-1:0] rec_out_vc;
  logic rec_tag;
  logic out_tag;
  logic rec_out_tag;

  // Search inputs and results
  logic [3:0][NUM_RVC-1:0] vc_ready;
  logic [3:0][NUM_RVC-1:0] vc_tag;
  logic [3:0][NUM_RVC-1:0] vc_held;
  logic [3:0][NUM_RVC-1:0] vc_same_launch;
  logic [3:0][NUM_RVC-1:0] vc_same_packet;
  logic [3:0] claim_valid;
  logic [3:0] claim_ours;
  logic [3:0] claim_older;
  logic [3:0] claim_open;
  logic taken;
  logic out_of_ttl;
  logic [1:0] take_index;
  logic [VC_INDEX_W-1:0] take_vc;
  logic take_tag;
  logic take_productive;
  logic [3:0] tried_next;
  logic refused_busy;
  cause_t search_causes;
  logic [3:0] claim_set;
  logic [4:0] claims_of_packet;

  // Verdicts from the fault map
  logic [3:0] next_is_dst;
  logic [3:0] far_cut;
  logic [3:0] dead_end;
  logic cut_off;

  // Launch refused only by this router's own circuits
  logic [3:0] port_local_busy;
  logic launch_wait;

  // Local recovery VCs at the destination
  logic [NUM_RVC-1:0] local_ready;
  logic [NUM_RVC-1:0] local_tag;
  logic [NUM_RVC-1:0] local_foreign;
  logic local_grantable;
  logic local_claim_ours;
  logic local_claim_older;

  // Pad the output VC tables to every index of OVC_W, so no read passes their end
  localparam int unsigned NOVC_PAD = 1 << OVC_W;
  ovc_t [NOVC_PAD-1:0] out_pad;
  logic [NOVC_PAD-1:0][2:0] port_pad;
  logic [NOVC_PAD-1:0][VC_W-1:0] vc_pad;
  logic [NOVC_PAD-1:0] tail_pad;

  always_comb begin
    out_pad  = '0;
    port_pad = '0;
    vc_pad   = '0;
    tail_pad = '0;
    for (int e = 0; e < NOVC; e++) begin
      out_pad[e]  = table_out[e];
      port_pad[e] = table_port[e];
      vc_pad[e]   = table_vc[e];
      tail_pad[e] = tail_sent[e];
    end
  end

  assign out_read = out_pad[out_index];
  assign rec_out_valid = out_pad[rec_read.out].valid;
  assign rec_out_src = out_pad[rec_read.out].src;
  assign rec_out_port = port_pad[rec_read.out];
  assign rec_out_vc = vc_pad[rec_read.out];
  assign rec_owns_out = rec_read.valid && rec_read.out_valid && rec_read.out == out_index;
  assign out_owned = out_read.valid && out_read.src == rec_index;

  // Take the tags of the hops from bit 0 of their indices
  assign rec_tag = rec_index[0];
  assign out_tag = out_index[0];
  assign rec_out_tag = rec_read.out[0];

  // Messages name the VC and tag of their hop
  function automatic circ_msg_t message(circ_op_e op, logic [VC_W-1:0] vc, logic tag);
    circ_msg_t msg;
    msg = '0;
    msg.op = op;
    msg.vc = vc;
    msg.tag = tag;
    return msg;
  endfunction

  lnc_probe_view #(
      .NUM_RVC(NUM_RVC)
  ) u_view (
      .dead             (dead),
      .kind             (kind),
      .step_view        (step_view),
      .rec_class        (rec_class),
      .out_committed    (out_read.com),
      .table_out        (table_out),
      .credit_full      (credit_full),
      .tail_sent        (tail_sent),
      .claim            (claim),
      .view             (view),
      .vc_ready         (vc_ready),
      .vc_tag           (vc_tag),
      .vc_held          (vc_held),
      .vc_same_launch   (vc_same_launch),
      .vc_same_packet   (vc_same_packet),
      .claim_valid      (claim_valid),
      .claim_ours       (claim_ours),
      .claim_older      (claim_older),
      .claim_open       (claim_open),
      .port_local_busy  (port_local_busy),
      .local_ready      (local_ready),
      .local_tag        (local_tag),
      .local_foreign    (local_foreign),
      .local_grantable  (local_grantable),
      .local_claim_ours (local_claim_ours),
      .local_claim_older(local_claim_older)
  );

  assign at_destination = view.owner.dst == tile;

  // Find a cut-off destination and dead-end neighbors in the fault map
  // A port whose coordinate would wrap names no neighbor, and every link of a
  // neighbor that its fault-state messages report dead stays dead until reset.
  for (genvar m = 0; m < 4; m++) begin : g_neighbor
    localparam port_e PORT = port_e'(m + 1);
    localparam int unsigned BACK = (m + 2) % 4;
    logic in_range;
    logic [3:0] links_dead;

    if (m == 0) begin : g_north
      assign in_range = tile.y != '0;
    end else if (m == 1) begin : g_east
      assign in_range = tile.x != '1;
    end else if (m == 2) begin : g_south
      assign in_range = tile.y != '1;
    end else begin : g_west
      assign in_range = tile.x != '0;
    end

    assign links_dead = neighbor_dead[m] | (4'(own_dead[m]) << BACK);
    assign next_is_dst[m] = in_range && neighbor(tile, PORT) == view.owner.dst;
    assign far_cut[m] = next_is_dst[m] && (neighbor_router_dead[m] || links_dead == '1);
    assign dead_end[m] = !next_is_dst[m] && (neighbor_dead[m] | (4'(1) << BACK)) == '1;
  end

  assign cut_off = far_cut != '0 || cached_cut;

  // Claims of the step's packet at this router, which its COMPLETE clears
  assign claims_of_packet = {claim_ours, local_claim_ours};

  assign launch_wait = kind == EV_LAUNCH && refused_busy && port_local_busy == '1 && dead != '1;

  lnc_probe_search #(
      .NUM_RVC(NUM_RVC)
  ) u_search (
      .tile           (tile),
      .dst            (view.owner.dst),
      .in_valid       (!is_switch),
      .in_index       (2'(rec_port - 3'd1)),
      .tried          (view.tried),
      .budget         (view.budget),
      .ttl            (view.ttl),
      .cached_valid   (cached),
      .cached_index   (cached_index),
      .dead           (dead),
      .dead_end       (dead_end),
      .vc_ready       (vc_ready),
      .vc_tag         (vc_tag),
      .vc_held        (vc_held),
      .vc_same_launch (vc_same_launch),
      .vc_same_packet (vc_same_packet),
      .claim_valid    (claim_valid),
      .claim_ours     (claim_ours),
      .claim_older    (claim_older),
      .claim_open     (claim_open),
      .taken          (taken),
      .out_of_ttl     (out_of_ttl),
      .take_index     (take_index),
      .take_vc        (take_vc),
      .take_tag       (take_tag),
      .take_productive(take_productive),
      .tried_next     (tried_next),
      .refused_busy   (refused_busy),
      .causes         (search_causes),
      .claim_set      (claim_set)
  );

  // Decide and write
  always_comb begin
    rec_t r;
    logic busy_total;
    logic back;
    logic back_no_ttl;
    logic free_record;
    logic [VC_INDEX_W-1:0] local_pick;
    logic local_pick_tag;
    logic local_found;
    probe_head_t probe;
    circ_msg_t up;
    logic up_valid;

    decision = '0;
    error = '0;
    r = view;
    busy_total = 1'b0;
    back = 1'b0;
    back_no_ttl = 1'b0;
    free_record = 1'b0;
    search_step = 1'b0;
    up = '0;
    up_valid = 1'b0;
    local_pick = '0;
    local_pick_tag = 1'b0;
    local_found = 1'b0;
    probe = '0;

    decision.up_mesh = 2'(rec_port - 3'd1);
    decision.claim_class = rec_class;
    decision.claim_data.valid = 1'b1;
    decision.claim_data.owner = view.owner;
    decision.claim_data.age = view.age;

    if (ack_first) begin
      decision.up_first = 1'b1;
      decision.up_first_msg = message(CIRC_ACK, rec_vc, rec_tag);
      decision.up_first_msg.info = CIRC_INFO_W'(view.k);
    end

    case (kind)
      // Accept a probe, at the destination or on the way
      EV_PROBE: begin
        decision.rec_we = 1'b1;
        decision.init_rec = 1'b1;
        decision.clear_arrival = 1'b1;
        if (at_destination) begin
          for (int i = NUM_RVC - 1; i >= 0; i--) begin
            if (local_ready[i]) begin
              local_pick = VC_INDEX_W'(i);
              local_pick_tag = local_tag[i];
              local_found = local_grantable;
            end
          end
          if (local_found) begin
            decision.alloc_we = 1'b1;
            decision.alloc_index = {
              (OVC_W - 1)'(int'(rec_class) * NUM_RVC) + (OVC_W - 1)'(local_pick), local_pick_tag
            };
            decision.alloc_data.valid = 1'b1;
            decision.alloc_data.owner = view.owner;
            decision.alloc_data.launch_seq = view.launch_seq;
            decision.alloc_data.src = rec_index;
            decision.alloc_data.com = 1'b1;
            decision.alloc_data.cpl = 1'b1;
            decision.claim_clear = claims_of_packet;
            r.out_valid = 1'b1;
            r.out = decision.alloc_index;
            r.committed = 1'b1;
            r.cpl = 1'b1;
            up = message(CIRC_COMPLETE, rec_vc, rec_tag);
            up_valid = 1'b1;
            decision.bind_valid = 1'b1;
            decision.bind_in_port = port_e'(rec_port);
            decision.bind_in_vc = rec_vc;
            decision.bind_out_port = PORT_LOCAL;
            decision.bind_out_vc = recovery_vc(rec_class, int'(local_pick), NUM_VC, NUM_RVC);
          end else begin
            r.busy = 1'b1;
            r.causes.busy = 1'b1;
            decision.claim_set[PORT_LOCAL] = (local_foreign != '0)
                && !(claim[PORT_LOCAL][rec_class].valid && !local_claim_ours && local_claim_older);
            back = 1'b1;
          end
        end else if (cut_off) begin
          // Answer with the cut-off verdict behind any ACK of this step
          up = message(CIRC_KILL, rec_vc, rec_tag);
          up.cause = r.causes;
          up.cause.busy = r.busy;
          up.info = CIRC_INFO_W'(KILL_UNREACHABLE);
          up_valid = 1'b1;
          r.killed = 1'b1;
          r.out_valid = 1'b0;
          decision.kill = 1'b1;
        end else begin
          search_step = 1'b1;
        end
      end

      // Give the cut-off verdict without a probe
      EV_LAUNCH: begin
        if (cut_off) begin
          decision.rec_we = 1'b1;
          decision.act = 1'b1;
          decision.act_kind = ACT_DECERR;
          r.valid = 1'b0;
        end else begin
          search_step = 1'b1;
        end
      end

      // Pass an ACK back or commit the output hop
      EV_ACK: begin
        decision.consume_ack = 1'b1;
        if (!out_owned || !rec_owns_out) begin
          error.foreign_message = 1'b1;
        end else if (ack_d == '0) begin
          decision.mod_we = 1'b1;
          decision.mod_index = out_index;
          decision.mod_data = out_read;
          decision.mod_data.com = 1'b1;
          if (is_switch) begin
            decision.act = 1'b1;
            decision.act_kind = ACT_COMMIT;
          end else if (rec_owns_out && !r.killed && !r.committed) begin
            decision.rec_we = 1'b1;
            r.committed = 1'b1;
            decision.bind_valid = 1'b1;
          end
        end else if (is_switch) begin
          error.ack_at_switch = 1'b1;
        end else begin
          error.ack_without_u = rec_read.u == '0;
          decision.rec_we = 1'b1;
          r.u = rec_read.u - 1'b1;
          if (!rec_read.indead) begin
            up = message(CIRC_ACK, rec_vc, rec_tag);
            up.info = CIRC_INFO_W'(ack_d - 1'b1);
            up_valid = 1'b1;
          end
        end
      end

      EV_TERM: begin
        decision.clear_term = 1'b1;
        decision.mod_index  = out_index;
        decision.mod_data   = '0;
        if (!out_owned || !rec_owns_out) begin
          error.foreign_message = 1'b1;
        end else begin
          decision.mod_we = 1'b1;
          decision.rec_we = 1'b1;
          case (term.op)
            CIRC_COMPLETE: begin
              decision.mod_data = out_read;
              decision.mod_data.com = 1'b1;
              decision.mod_data.cpl = 1'b1;
              decision.claim_clear = claims_of_packet;
              decision.fill = out_port != 3'(PORT_LOCAL);
              decision.fill_dst = out_read.owner.dst;
              decision.fill_index = 2'(out_port - 3'd1);
              if (is_switch) begin
                decision.act = 1'b1;
                decision.act_kind = ACT_COMPLETE;
                r.valid = 1'b0;
              end else begin
                r.cpl = 1'b1;
                if (r.indead && !rec_got) begin
                  decision.mod_data = '0;
                  decision.forward = !own_dead[2'(out_port-3'd1)];
                  decision.forward_mesh = 2'(out_port - 3'd1);
                  decision.forward_msg = message(CIRC_ABORT, out_vc, out_tag);
                  free_record = 1'b1;
                end else begin
                  if (!r.committed) begin
                    r.committed = 1'b1;
                    decision.bind_valid = 1'b1;
                  end
                  if (!r.indead) begin
                    up = message(CIRC_COMPLETE, rec_vc, rec_tag);
                    up_valid = 1'b1;
                  end
                end
              end
            end

            CIRC_NACK: begin
              error.nack_committed  = out_read.com;
              error.nack_u_mismatch = {term.cut, term.cause.ttl} != rec_read.u[1:0];
              if (!is_switch && rec_read.indead) begin
                free_record = 1'b1;
              end else begin
                search_step = 1'b1;
              end
            end

            CIRC_KILL: begin
              error.kill_after_complete = out_read.cpl;
              decision.mod_data = out_read;
              decision.mod_data.abort_due = 1'b1;
              r.out_valid = 1'b0;
              busy_total = rec_read.busy || term.cause.busy;

              // Keep a cut-off verdict for later launches and probes here
              if (kill_kind_e'(term.info[1:0]) == KILL_UNREACHABLE) begin
                decision.fill = 1'b1;
                decision.fill_cut = 1'b1;
                decision.fill_dst = out_read.owner.dst;
              end
              if (is_switch) begin
                decision.act = 1'b1;
                r.valid = 1'b0;
                if (term.cut) begin
                  decision.act_kind = ACT_CUT;
                end else if (kill_kind_e'(term.info[1:0]) == KILL_UNREACHABLE) begin
                  decision.act_kind = ACT_DECERR;
                end else if (kill_kind_e'(term.info[1:0]) == KILL_TTL && rec_read.hold
                             && !busy_total) begin
                  decision.act_kind = ACT_DECERR;
                end else begin
                  decision.act_kind = busy_total ? ACT_RETRY_BUSY : ACT_RETRY;
                end
              end else if (rec_read.indead) begin
                free_record = 1'b1;
              end else begin
                up = term;
                up.vc = rec_vc;
                up.tag = rec_tag;
                up.cause.busy = busy_total;
                up.cause.budget = term.cause.budget || rec_read.causes.budget;
                up.cause.dead = term.cause.dead || rec_read.causes.dead;
                up_valid = 1'b1;
                r.killed = 1'b1;
                r.busy = busy_total;
                decision.kill = 1'b1;
              end
            end

            default: error.foreign_message = 1'b1;
          endcase
        end
      end

      // Close the hop of a dead output link
      EV_DEAD: begin
        if (out_read.valid) begin
          decision.mod_we = 1'b1;
          decision.mod_index = out_index;
          decision.mod_data = '0;
        end
        if (out_read.valid && out_owned && rec_owns_out && !out_read.abort_due) begin
          decision.rec_we = 1'b1;
          if (!out_read.com) begin
            if (!is_switch && rec_read.indead) begin
              free_record = 1'b1;
            end else begin
              search_step = 1'b1;
            end
          end else if (!out_read.cpl) begin
            r.out_valid = 1'b0;
            if (is_switch) begin
              decision.act = 1'b1;
              decision.act_kind = out_flit_sent ? ACT_CUT
                                                : (rec_read.busy ? ACT_RETRY_BUSY : ACT_RETRY);
              r.valid = 1'b0;
            end else if (rec_read.indead) begin
              free_record = 1'b1;
            end else begin
              up = message(CIRC_KILL, rec_vc, rec_tag);
              up.cause = rec_read.causes;
              up.cause.dead = 1'b1;
              up.cause.busy = rec_read.busy;
              up.cut = out_flit_sent;
              up.info = CIRC_INFO_W'(KILL_DEAD);
              up_valid = 1'b1;
              r.killed = 1'b1;
              decision.kill = 1'b1;
            end
          end else begin
            r.out_valid = 1'b0;
            r.out_dead  = 1'b1;
          end
        end
      end

      // Free a killed record, or pass ABORT along a completed one
      EV_ABORT: begin
        decision.clear_abort = 1'b1;
        if (rec_read.valid) begin
          decision.rec_we = 1'b1;
          free_record = 1'b1;
          if (!rec_read.killed) begin
            error.abort_unexpected = !rec_read.cpl;
            if (rec_read.out_valid && rec_out_valid && rec_out_src == rec_index) begin
              decision.mod_we = 1'b1;
              decision.mod_index = rec_read.out;
              decision.mod_data = '0;
              decision.forward = rec_out_port != 3'(PORT_LOCAL) && !own_dead[2'(rec_out_port-3'd1)];
              decision.forward_mesh = 2'(rec_out_port - 3'd1);
              decision.forward_msg = message(CIRC_ABORT, rec_out_vc, rec_out_tag);
            end
          end
        end else begin
          error.abort_unexpected = 1'b1;
        end
      end

      EV_INDEAD: begin
        if (rec_read.valid) begin
          decision.rec_we = 1'b1;
          r.indead = 1'b1;
          if (rec_read.killed) begin
            free_record = 1'b1;
          end else if (!rec_got && (rec_read.cpl || rec_read.out_dead)) begin
            free_record = 1'b1;
            if (rec_read.out_valid && rec_out_valid && rec_out_src == rec_index) begin
              decision.mod_we = 1'b1;
              decision.mod_index = rec_read.out;
              decision.mod_data = '0;
              decision.forward = rec_out_port != 3'(PORT_LOCAL) && !own_dead[2'(rec_out_port-3'd1)];
              decision.forward_mesh = 2'(rec_out_port - 3'd1);
              decision.forward_msg = message(CIRC_ABORT, rec_out_vc, rec_out_tag);
            end
          end
        end
      end

      EV_DRAIN: begin
        if (rec_read.drain && !rec_read.valid) begin
          decision.rec_we = 1'b1;
          r.drain = 1'b0;
        end
      end

      EV_RELEASE: begin
        if (rec_read.valid && !rec_read.killed && rec_read.cpl && rec_tail_out) begin
          decision.rec_we = 1'b1;
          free_record = 1'b1;
        end
      end

      EV_ABORT_SEND: begin
        if (out_read.valid && out_read.abort_due) begin
          decision.mod_we = 1'b1;
          decision.mod_index = out_index;
          decision.mod_data = '0;
          decision.forward = out_port != 3'(PORT_LOCAL) && !own_dead[2'(out_port-3'd1)];
          decision.forward_mesh = 2'(out_port - 3'd1);
          decision.forward_msg = message(CIRC_ABORT, out_vc, out_tag);
        end
      end

      // Free a finished hop and let its record forget it
      EV_OVC_RELEASE: begin
        if (out_read.valid && !out_read.abort_due && out_read.cpl && tail_pad[out_index]) begin
          decision.mod_we = 1'b1;
          decision.mod_index = out_index;
          decision.mod_data = '0;
          if (out_owned && rec_owns_out) begin
            decision.rec_we = 1'b1;
            r.out_valid = 1'b0;
          end
        end
      end

      default: ;
    endcase

    // Take the next candidate or fail the step
    if (search_step) begin
      decision.rec_we = 1'b1;
      r.tried = tried_next;
      r.busy = view.busy || refused_busy;
      r.causes.ttl = view.causes.ttl || search_causes.ttl;
      r.causes.busy = view.causes.busy || search_causes.busy;
      r.causes.budget = view.causes.budget || search_causes.budget;
      r.causes.dead = view.causes.dead || search_causes.dead;
      // Claim no port held by this router's own circuits once a launch has its VC
      // Such a claim would outrank this router's next launch, which waits for
      // those circuits instead, until the claim times out.
      for (int m = 0; m < 4; m++) begin
        decision.claim_set[m+1] = claim_set[m] && !(kind == EV_LAUNCH && taken && port_local_busy[m]);
      end
      if (taken) begin
        decision.alloc_we = 1'b1;
        decision.alloc_index = {
          (OVC_W - 1)'((int'(take_index) + 1) * NRV + int'(rec_class) * NUM_RVC)
              + (OVC_W - 1)'(take_vc),
          take_tag
        };
        decision.alloc_data.valid = 1'b1;
        decision.alloc_data.owner = view.owner;
        decision.alloc_data.launch_seq = view.launch_seq;
        decision.alloc_data.src = rec_index;
        r.out_valid = 1'b1;
        r.out = decision.alloc_index;
        r.committed = 1'b0;
        r.ttl = view.ttl - 1'b1;

        probe.ttl = r.ttl;
        probe.detour = take_productive ? view.budget : view.budget - 1'b1;
        probe.uncommitted = r.u;
        probe.hold = r.hold;
        probe.busy = r.busy;
        probe.k = r.k;
        probe.switch_context = r.owner.switch_context;
        probe.launch_seq = r.launch_seq;
        probe.ptype = PKT_PROBE;
        probe.la_port = PORT_LOCAL;
        probe.age = r.age;
        probe.tag = take_tag;
        probe.mclass = r.owner.mclass;
        probe.switch_tile = r.owner.switch_tile;
        probe.dst = r.owner.dst;
        decision.probe = 1'b1;
        decision.probe_mesh = take_index;
        decision.probe_vc = recovery_vc(rec_class, int'(take_vc), NUM_VC, NUM_RVC);
        decision.probe_head = head_t'(probe);
        if (is_switch) begin
          decision.act = 1'b1;
          decision.act_kind = ACT_SENT;
          decision.launched = 1'b1;
        end
      end else if (is_switch) begin
        // Only a search that no busy VC touched can prove the destination unreachable
        decision.act = 1'b1;
        r.valid = 1'b0;
        if (launch_wait) begin
          decision.act_kind = ACT_WAIT;
        end else if (!r.busy && (!out_of_ttl || r.hold)) begin
          decision.act_kind = ACT_DECERR;
        end else begin
          decision.act_kind = r.busy ? ACT_RETRY_BUSY : ACT_RETRY;
        end
      end else begin
        back = 1'b1;
        back_no_ttl = out_of_ttl;
      end
    end

    // Backtrack, or kill a front that cannot
    if (back) begin
      decision.rec_we = 1'b1;
      if (r.indead) begin
        free_record = 1'b1;
      end else if (back_no_ttl || r.ttl == '0) begin
        up = message(CIRC_KILL, rec_vc, rec_tag);
        up.cause = r.causes;
        up.cause.ttl = 1'b1;
        up.cause.busy = r.busy;
        up.info = CIRC_INFO_W'(KILL_TTL);
        up_valid = 1'b1;
        r.killed = 1'b1;
        r.out_valid = 1'b0;
        decision.kill = 1'b1;
      end else if (r.hold || r.u != '0) begin
        up = message(CIRC_NACK, rec_vc, rec_tag);
        up.cause = r.causes;
        up.cause.busy = r.busy;
        {up.cut, up.cause.ttl} = 2'(r.u - 1'b1);
        up.info = r.ttl - 1'b1;
        up_valid = 1'b1;
        free_record = 1'b1;
        decision.nack = 1'b1;
      end else begin
        up = message(CIRC_KILL, rec_vc, rec_tag);
        up.cause = r.causes;
        up.cause.ttl = 1'b0;
        up.cause.busy = r.busy;
        up.info = CIRC_INFO_W'(KILL_STUCK);
        up_valid = 1'b1;
        r.killed = 1'b1;
        r.out_valid = 1'b0;
        decision.kill = 1'b1;
      end
    end

    // Free the record and drain its VC unless its tail has passed
    // After the tail the VC may already carry the circuit of the other tag.
    if (free_record) begin
      decision.rec_we = 1'b1;
      r.valid = 1'b0;
      r.drain = !rec_tail_out;
      r.killed = 1'b0;
      r.out_valid = 1'b0;
    end

    // Queue the message for the input link behind an ACK of this step
    if (up_valid && !is_switch) begin
      if (decision.up_first) begin
        decision.up_second = 1'b1;
        decision.up_second_msg = up;
      end else begin
        decision.up_first = 1'b1;
        decision.up_first_msg = up;
      end
    end

    // Bind the input VC once its output hop is committed
    if (decision.bind_valid && !is_switch && kind != EV_PROBE) begin
      decision.bind_in_port = port_e'(rec_port);
      decision.bind_in_vc = rec_vc;
      decision.bind_out_port = port_e'(out_port);
      decision.bind_out_vc = out_vc;
    end
    if (is_switch) begin
      decision.bind_valid = 1'b0;
      decision.act_port = port_e'(out_port);
      decision.act_vc = out_vc;
      if (decision.alloc_we) begin
        decision.act_port = port_e'(int'(take_index) + 1);
        decision.act_vc   = decision.probe_vc;
      end
    end

    error.taken_twice = decision.alloc_we && out_pad[decision.alloc_index].valid
        && !(decision.mod_we && decision.mod_index == decision.alloc_index);
    decision.rec_data = r;
  end

endmodule
