// Probe unit checker

module lnc_probe_chk #(
    parameter int unsigned NUM_VC = lnc_pkg::NUM_VC_DEFAULT,
    parameter int unsigned NUM_RVC = lnc_pkg::NUM_RVC_DEFAULT,
    localparam int unsigned NVC = lnc_pkg::NUM_CLASSES * (NUM_VC + NUM_RVC),
    parameter int unsigned NSW = lnc_pkg::NUM_PORTS * lnc_pkg::NUM_CLASSES * NUM_VC,
    localparam int unsigned NRV = lnc_pkg::NUM_CLASSES * NUM_RVC,
    localparam int unsigned TAGS = lnc_probe_pkg::CIRCUIT_TAGS,
    localparam int unsigned NREC_IN = lnc_pkg::NUM_MESH_PORTS * NRV * TAGS,
    localparam int unsigned NREC = NREC_IN + NSW,
    localparam int unsigned NOVC = lnc_pkg::NUM_PORTS * NRV * TAGS,
    localparam int unsigned NREQ = NREC + NOVC,
    parameter int unsigned TXQ_DEPTH = 4,
    localparam int unsigned ARRIVAL_STEP_MAX = lnc_probe_pkg::arrival_step_max(NREC_IN),
    localparam int unsigned OTHER_STEP_MAX = lnc_probe_pkg::other_step_max(NREQ),
    localparam int unsigned ARRIVAL_WAIT_MAX = lnc_probe_pkg::arrival_wait_max(NREC_IN)
) (
    // A checker reads only the fields and bits that its rules need.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic rst_n,
    input logic fire,
    input logic stall,
    input logic [NREQ-1:0] request,
    input logic [NREQ-1:0] pick,
    input logic [NREC_IN-1:0] arrival_waiting,
    input logic [NREC_IN-1:0] arrival_class,
    input logic [NREC_IN-1:0] rec_front,
    input logic [NREC_IN-1:0][$clog2(lnc_probe_pkg::DRAIN_CYCLES+1)-1:0] drain_timer,
    input lnc_probe_pkg::decision_t decision,
    input lnc_probe_pkg::protocol_error_t protocol_error,
    input lnc_probe_pkg::rec_t [NREC-1:0] rec,
    input lnc_probe_pkg::ovc_t [NOVC-1:0] out,
    input logic [3:0] rx_valid,
    input lnc_pkg::circ_msg_t [3:0] rx_msg,
    input logic [3:0] probe_valid,
    input logic [3:0][lnc_pkg::VC_W-1:0] probe_vc,
    input lnc_pkg::head_t [3:0] probe_head,
    input logic [NREC_IN-1:0] arrival_valid,
    input logic [NREC_IN-1:0] abort_flag,
    input logic [NOVC-1:0][lnc_probe_pkg::ACK_COUNT_W-1:0] ack_count,
    input logic [NOVC-1:0] term_valid,
    input logic [3:0][$clog2(TXQ_DEPTH+1)-1:0] txq_count,
    input logic [lnc_pkg::NUM_PORTS-1:0][NVC-1:0] record_bind_load,
    input logic [lnc_pkg::NUM_PORTS-1:0][NVC-1:0][lnc_pkg::VC_W-1:0] record_bind_vc,
    input logic [lnc_pkg::NUM_PORTS-1:0][NVC-1:0] discard_q,
    input lnc_pkg::coord_t tile,
    input lnc_pkg::fault_map_t fault_map,
    input lnc_probe_pkg::event_e step_kind,
    input logic [lnc_probe_pkg::REC_W-1:0] step_rec,
    input logic [lnc_probe_pkg::OVC_W-1:0] step_out,
    input logic [NREC_IN-1:0] tail_out,
    input logic [NOVC-1:0] tail_sent,
    input lnc_pkg::circ_msg_t step_term,
    input logic step_cached_cut,
    input lnc_probe_pkg::claim_t [lnc_pkg::NUM_PORTS-1:0][lnc_pkg::NUM_CLASSES-1:0] claim,
    input logic [NOVC-1:0] out_credit_full
    /* verilator lint_on UNUSEDSIGNAL */
);
  import lnc_pkg::*;
  import lnc_probe_pkg::*;

  // Decode a recovery VC number into its table index within a port
  function automatic int rv_index(logic [VC_W-1:0] vc);
    int offset;
    offset = int'(vc);
    if (offset >= int'(NUM_VC + NUM_RVC))
      return offset - int'(NUM_VC + NUM_RVC) - int'(NUM_VC) + int'(NUM_RVC);
    return offset - int'(NUM_VC);
  endfunction

  // Protocol rules of one pipeline step
  a_nack_uncommitted :
  assert property (@(posedge clk) disable iff (!rst_n) fire |-> !protocol_error.nack_committed)
  else $error("NACK arrived for a committed hop");

  a_nack_u :
  assert property (@(posedge clk) disable iff (!rst_n) fire |-> !protocol_error.nack_u_mismatch)
  else $error("u carried by NACK differs from the record");

  a_ack_switch :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire |-> !protocol_error.ack_at_switch && !protocol_error.ack_without_u)
  else $error("ACK with a distance above zero that no uncommitted hop explains");

  a_foreign :
  assert property (@(posedge clk) disable iff (!rst_n) fire |-> !protocol_error.foreign_message)
  else $error("circuit message for a hop this router does not hold");

  a_kill_complete :
  assert property (@(posedge clk) disable iff (!rst_n) fire |-> !protocol_error.kill_after_complete)
  else $error("KILL after COMPLETE on one hop");

  a_abort_expected :
  assert property (@(posedge clk) disable iff (!rst_n) fire |-> !protocol_error.abort_unexpected)
  else $error("ABORT into a record that is neither killed nor complete");

  a_taken_once :
  assert property (@(posedge clk) disable iff (!rst_n) fire |-> !protocol_error.taken_twice)
  else $error("output VC entry %0d given while held", decision.alloc_index);

  // A message acts only on the entry and record of its own tag
  logic step_input;
  logic [lnc_probe_pkg::OVC_W-1:0] step_rec_out;
  assign step_input   = step_rec < REC_W'(NREC_IN);
  assign step_rec_out = rec[step_rec].out;

  a_own_tag_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire && decision.mod_we && step_kind inside {EV_ACK, EV_TERM} |-> decision.mod_index == step_out)
  else $error("message for entry %0d wrote entry %0d", step_out, decision.mod_index);

  a_own_tag_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire && decision.mod_we && step_kind == EV_ABORT |-> decision.mod_index == step_rec_out)
  else $error("ABORT of record %0d wrote entry %0d", step_rec, decision.mod_index);

  a_own_tag_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire && decision.rec_we && step_kind inside {EV_ACK, EV_TERM} |-> out[step_out].src == step_rec)
  else $error("message for entry %0d wrote record %0d", step_out, step_rec);

  // Every message names the tag of its hop
  a_message_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire && step_input |->
        (!decision.up_first || decision.up_first_msg.tag == step_rec[0])
        && (!decision.up_second || decision.up_second_msg.tag == step_rec[0]))
  else $error("message of record %0d with tag %0d", step_rec, decision.up_first_msg.tag);

  a_forward_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire && decision.forward |-> decision.forward_msg.tag == decision.mod_index[0])
  else $error("ABORT with tag %0d for entry %0d", decision.forward_msg.tag, decision.mod_index);

  probe_head_t step_probe;
  assign step_probe = probe_head_t'(decision.probe_head);

  a_probe_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire && decision.probe |-> step_probe.tag == decision.alloc_index[0])
  else $error("probe for entry %0d with another tag", decision.alloc_index);

  // One owner per recovery output VC
  logic [NOVC-1:0][REC_W-1:0] owners;

  always_comb begin
    owners = '0;
    for (int i = 0; i < NREC; i++) begin
      if (rec[i].valid && rec[i].out_valid) owners[rec[i].out] += REC_W'(1);
    end
  end

  for (genvar e = 0; e < NOVC; e++) begin : g_out
    a_one_owner :
    assert property (@(posedge clk) disable iff (!rst_n) owners[e] <= REC_W'(1))
    else $error("output VC entry %0d has %0d owners", e, owners[e]);
  end

  // At most one circuit owns the data of a hop VC
  for (genvar h = 0; h < NOVC / TAGS; h++) begin : g_out_data
    a_one_data_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(out[h*TAGS].valid && !tail_sent[h*TAGS] && out[h*TAGS+1].valid && !tail_sent[h*TAGS+1]))
    else $error("both tags of output VC entry pair %0d own data", h);
  end

  for (genvar h = 0; h < NREC_IN / TAGS; h++) begin : g_in_data
    a_one_data_record :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(rec[h*TAGS].valid && !tail_out[h*TAGS] && rec[h*TAGS+1].valid && !tail_out[h*TAGS+1]))
    else $error("both tags of input record pair %0d wait for data", h);
  end

  for (genvar i = 0; i < NREC; i++) begin : g_owner
    a_owner_holds :
    assert property (@(posedge clk) disable iff (!rst_n)
        rec[i].valid && rec[i].out_valid |->
          out[rec[i].out].valid && out[rec[i].out].src == REC_W'(i))
    else $error("record %0d points at output VC %0d, which it does not own", i, rec[i].out);
  end

  // No arriving message is lost
  for (genvar m = 0; m < 4; m++) begin : g_arrival
    logic [OVC_W-1:0] e;
    logic [$clog2(NREC_IN)-1:0] r;
    logic [$clog2(NREC_IN)-1:0] rp;
    probe_head_t head;
    assign head = probe_head_t'(probe_head[m]);
    assign e = OVC_W'(((m + 1) * NRV + rv_index(rx_msg[m].vc)) * TAGS + int'(rx_msg[m].tag));
    assign r = ($clog2(NREC_IN))'((m * NRV + rv_index(rx_msg[m].vc)) * TAGS + int'(rx_msg[m].tag));
    assign rp = ($clog2(NREC_IN))'((m * NRV + rv_index(probe_vc[m])) * TAGS + int'(head.tag));

    a_message_vc :
    assert property (@(posedge clk) disable iff (!rst_n) rx_valid[m] |-> vc_is_recovery(
        rx_msg[m].vc, NUM_VC, NUM_RVC
    ))
    else $error("circuit message on port %0d names normal VC %0d", m, rx_msg[m].vc);

    a_backward_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        rx_valid[m] && rx_msg[m].op != CIRC_ABORT |-> out[e].valid)
    else
      $error(
          "%s on port %0d for released hop VC %0d tag %0d",
          rx_msg[m].op.name(),
          m,
          rx_msg[m].vc,
          rx_msg[m].tag
      );

    a_term_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        rx_valid[m] && rx_msg[m].op inside {CIRC_COMPLETE, CIRC_NACK, CIRC_KILL}
          |-> !term_valid[e])
    else
      $error("second final message on port %0d VC %0d before the first was taken", m, rx_msg[m].vc);

    a_ack_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        rx_valid[m] && rx_msg[m].op == CIRC_ACK |->
          ack_count[e] <= ACK_COUNT_W'(rec[out[e].src].k))
    else $error("more than K + 1 ACKs waiting on port %0d VC %0d", m, rx_msg[m].vc);

    a_abort_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        rx_valid[m] && rx_msg[m].op == CIRC_ABORT |-> !abort_flag[r])
    else $error("second ABORT on port %0d VC %0d before the first was taken", m, rx_msg[m].vc);

    a_probe_once :
    assert property (@(posedge clk) disable iff (!rst_n) probe_valid[m] |-> vc_is_recovery(
        probe_vc[m], NUM_VC, NUM_RVC
    ) && !arrival_valid[rp])
    else $error("probe on port %0d VC %0d lost", m, probe_vc[m]);

    a_txq_room :
    assert property (@(posedge clk) disable iff (!rst_n) txq_count[m] <= ($clog2(
        TXQ_DEPTH + 1
    ))'(TXQ_DEPTH))
    else $error("message queue of port %0d overflowed", m);
  end

  // A probe arrival is taken within ARRIVAL_WAIT_MAX cycles: it never waits for a resource
  // Cycles in which stage 3 waits for queue room, a record of the VC waits for the ABORT
  // of its killed circuit, or the VC still holds flits after a drain, or the input link is
  // dead, are not the pipeline's and are not counted.
  for (genvar r = 0; r < NREC_IN; r++) begin : g_wait
    localparam int unsigned M = r / (NRV * TAGS);
    localparam int unsigned OTHER = r ^ 1;
    int   waited;
    logic counted;
    assign counted = !stall && !fault_map.own_dead[M]
        && !(rec[r].valid && rec[r].killed && !abort_flag[r])
        && !(rec[r].drain && drain_timer[r] == '0 && rec_front[r])
        && !(rec[OTHER].valid && rec[OTHER].killed && !tail_out[OTHER] && !abort_flag[OTHER])
        && !(rec[OTHER].drain && drain_timer[OTHER] == '0 && rec_front[OTHER]);

    always_ff @(posedge clk) begin
      if (!rst_n || !arrival_valid[r]) waited <= 0;
      else waited <= waited + int'(counted);
    end

    a_probe_taken :
    assert property (@(posedge clk) disable iff (!rst_n) waited <= int'(ARRIVAL_WAIT_MAX))
    else $error("probe of record %0d waited %0d cycles", r, waited);
  end

  // Every request is picked within the wait of its class
  for (genvar i = 0; i < NREQ; i++) begin : g_step_wait
    logic first_class;
    int   arrival_waited;
    int   other_waited;
    if (i < NREC_IN) begin : g_record
      assign first_class = arrival_class[i];
    end else begin : g_other
      assign first_class = 1'b0;
    end

    always_ff @(posedge clk) begin
      if (!rst_n || !request[i] || !first_class || (pick[i] && !stall)) arrival_waited <= 0;
      else if (!stall) arrival_waited <= arrival_waited + 1;
      if (!rst_n || !request[i] || first_class || (pick[i] && !stall)) other_waited <= 0;
      else if (!stall) other_waited <= other_waited + 1;
    end

    a_arrival_step :
    assert property (@(posedge clk) disable iff (!rst_n) arrival_waited <= int'(ARRIVAL_STEP_MAX))
    else $error("entry %0d with an arrival waited %0d cycles for stage 1", i, arrival_waited);

    a_other_step :
    assert property (@(posedge clk) disable iff (!rst_n) other_waited <= int'(OTHER_STEP_MAX))
    else $error("entry %0d waited %0d cycles for stage 1", i, other_waited);
  end

  // Recovery resources wait only on recovery resources
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    for (genvar v = 0; v < NVC; v++) begin : g_vc
      localparam logic [VC_W-1:0] VC = VC_W'(v);
      if (vc_is_recovery(VC, NUM_VC, NUM_RVC)) begin : g_recovery
        a_bind_recovery :
        assert property (@(posedge clk) disable iff (!rst_n)
            record_bind_load[p][v] |->
              vc_is_recovery(
            record_bind_vc[p][v], NUM_VC, NUM_RVC
        ) && vc_class(
            record_bind_vc[p][v], NUM_VC, NUM_RVC
        ) == vc_class(
            VC, NUM_VC, NUM_RVC
        ))
        else $error("port %0d recovery VC %0d bound to VC %0d", p, v, record_bind_vc[p][v]);
      end else begin : g_normal
        a_no_record_bind :
        assert property (@(posedge clk) disable iff (!rst_n)
            !record_bind_load[p][v] && !discard_q[p][v])
        else $error("circuit record controls normal VC %0d of port %0d", v, p);
      end
    end
  end

  // Decide from the fault map alone whether a neighbor of this tile is cut off
  function automatic logic cut_off_here(coord_t here, fault_map_t map, coord_t dst);
    logic found;
    found = 1'b0;
    for (int m = 0; m < 4; m++) begin
      coord_t next;
      logic wraps;
      logic [3:0] links;
      next  = here;
      wraps = 1'b0;
      case (m)
        0: begin
          wraps  = here.y == 4'd0;
          next.y = here.y - 4'd1;
        end
        1: begin
          wraps  = here.x == 4'd15;
          next.x = here.x + 4'd1;
        end
        2: begin
          wraps  = here.y == 4'd15;
          next.y = here.y + 4'd1;
        end
        default: begin
          wraps  = here.x == 4'd0;
          next.x = here.x - 4'd1;
        end
      endcase
      links = map.neighbor_dead[m];
      links[(m+2)%4] = links[(m+2)%4] || map.own_dead[m];
      if (!wraps && next == dst && (map.neighbor_router_dead[m] || links == 4'hF)) found = 1'b1;
    end
    return found;
  endfunction

  logic step_cut;
  logic step_kill_unreachable;
  logic kill_unreachable_sent;

  assign step_cut = cut_off_here(tile, fault_map, decision.rec_data.owner.dst) || step_cached_cut;
  assign step_kill_unreachable = step_kind == EV_TERM && step_term.op == CIRC_KILL
      && kill_kind_e'(step_term.info[1:0]) == KILL_UNREACHABLE;
  assign kill_unreachable_sent = (decision.up_first && decision.up_first_msg.op == CIRC_KILL
      && kill_kind_e'(decision.up_first_msg.info[1:0]) == KILL_UNREACHABLE)
      || (decision.up_second && decision.up_second_msg.op == CIRC_KILL
      && kill_kind_e'(decision.up_second_msg.info[1:0]) == KILL_UNREACHABLE);

  // DECERR only on a verdict
  a_verdict_kill :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire && kill_unreachable_sent |-> step_kill_unreachable || step_kind == EV_PROBE && step_cut)
  else $error("KILL(unreachable) for a destination that is not cut off here");

  a_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire && decision.act && decision.act_kind == ACT_DECERR
        |-> step_cut || step_kill_unreachable
          || !decision.rec_data.busy && !(step_kind == EV_TERM && step_term.cause.busy))
  else $error("DECERR without a verdict");

  // A grant leaves a claimant of higher rank one free VC
  logic hold_ok;

  always_comb begin
    int port;
    int mclass;
    int free;
    logic claimant_holds;
    claim_t held;
    hold_ok = 1'b1;
    port = int'(decision.alloc_index) / int'(NRV * TAGS);
    mclass = ((int'(decision.alloc_index) / int'(TAGS)) % int'(NRV)) / int'(NUM_RVC);
    held = claim[port][mclass];
    free = 0;
    claimant_holds = 1'b0;
    for (int i = 0; i < int'(NUM_RVC); i++) begin
      int   e;
      logic owns_data;
      logic tag_free;
      e = (port * int'(NRV) + mclass * int'(NUM_RVC) + i) * int'(TAGS);
      owns_data = 1'b0;
      tag_free = 1'b0;
      for (int t = 0; t < int'(TAGS); t++) begin
        if (out[e+t].valid && !tail_sent[e+t]) owns_data = 1'b1;
        if (!out[e+t].valid) tag_free = 1'b1;
        if (out[e+t].valid && out[e+t].owner == held.owner) claimant_holds = 1'b1;
      end
      if (!owns_data && tag_free && out_credit_full[e]) free++;
    end
    if (held.valid && held.owner != decision.alloc_data.owner && !claimant_holds && rank_of(
            held.age, held.owner
        ) > rank_of(
            decision.rec_data.age, decision.alloc_data.owner
        )) begin
      hold_ok = free >= 2;
    end
  end

  a_claim_hold :
  assert property (@(posedge clk) disable iff (!rst_n) fire && decision.alloc_we |-> hold_ok)
  else $error("output VC %0d taken from a claimant of higher rank", decision.alloc_index);

  // Every step fits the message queues
  a_step_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire && decision.up_first && decision.forward |-> decision.up_mesh != decision.forward_mesh)
  else $error("one step queued three messages on port %0d", decision.up_mesh);

endmodule
