// Credit invariant proof harness

module lnc_credit_formal #(
    parameter int unsigned FLIT_W = 8,
    parameter int unsigned NUM_VC = 1,
    parameter int unsigned NUM_RVC = 1,
    parameter int unsigned VC_DEPTH = 4,
    parameter int unsigned RVC_DEPTH = 4,
    localparam int unsigned NVC = lnc_pkg::NUM_CLASSES * (NUM_VC + NUM_RVC)
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    grant_now,
    input logic                [lnc_pkg::VC_W-1:0] grant_vc,
    input lnc_pkg::port_e                          grant_port,
    input logic                                    grant_tail,
    input lnc_pkg::credit_op_e                     event_op,
    input logic                [lnc_pkg::VC_W-1:0] event_vc,
    input logic                                    take_now
);
  import lnc_pkg::*;

  localparam int unsigned WIRE_DELAY = 2;
  localparam int unsigned COUNT_W = DEPTH_W + 2;

  typedef logic signed [COUNT_W-1:0] count_t;

  lnc_ovc_if #(.NVC(NVC)) ovc ();
  lnc_credit_if credit ();
  lnc_credit_if answer ();
  lnc_flit_if #(.FLIT_W(FLIT_W)) out ();
  lnc_probe_out_if #(.NVC(NVC)) circuit ();

  logic started;
  logic [NVC-1:0] st_vc_hot;
  logic grant_valid;
  credit_msg_t event_msg;
  logic staged_valid;
  credit_msg_t staged_msg;
  logic staged_taken;
  logic overflow;

  // Link stand-in
  logic [WIRE_DELAY-1:0] flit_wire_valid;
  logic [WIRE_DELAY-1:0][VC_W-1:0] flit_wire_vc;
  credit_msg_t [WIRE_DELAY-1:0] credit_wire;
  credit_msg_t [WIRE_DELAY-1:0] answer_wire;

  // Receiver stand-in and bookkeeping
  logic [NVC-1:0][DEPTH_W-1:0] occupied;
  logic [NVC-1:0][DEPTH_W-1:0] advertised;
  count_t [NVC-1:0] owed_credits;
  count_t [NVC-1:0] owed_depth;
  count_t [NVC-1:0] flits_in_flight;
  count_t [NVC-1:0] queued_credits;
  count_t [NVC-1:0] queued_depth;
  count_t [NVC-1:0] wire_flits;
  count_t [NVC-1:0] yields_in_flight;
  count_t [NVC-1:0] queued_yields;
  count_t [NVC-1:0] queued_recalls;
  logic [NVC-1:0] recall_open;
  logic [NVC-1:0][DEPTH_W-1:0] recall_depth;
  count_t [NVC-1:0] ahead_depth;
  logic [NVC-1:0] recall_ahead_ok;
  logic [NVC-1:0] recall_prefix_ok;
  logic [NVC-1:0] recall_phase;
  logic [NVC-1:0] shrink_behind;
  logic [NVC-1:0][1:0] given_bound;
  count_t [NVC-1:0] recall_prefix;
  count_t [NVC-1:0] prefix_depth;
  logic [NVC-1:0] prefix_ok;

  // Start from reset
  initial started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Grant only on credit
  assign grant_valid = grant_now && (grant_vc < VC_W'(NVC)) && ovc.credit_ok[grant_vc];
  assign st_vc_hot = grant_valid ? (NVC'(1) << grant_vc) : '0;

  assign ovc.va_valid = 1'b0;
  assign ovc.va_vc = '0;
  assign ovc.st_valid = grant_valid;
  assign ovc.st_in_port = grant_port;
  assign ovc.st_vc = grant_vc;
  assign ovc.st_tail = grant_tail;
  assign ovc.release_hot = '0;
  assign circuit.send_valid = 1'b0;
  assign circuit.send_vc = '0;
  assign circuit.send_head = '0;

  lnc_xbar_out #(
      .FLIT_W   (FLIT_W),
      .NUM_VC   (NUM_VC),
      .NUM_RVC  (NUM_RVC),
      .VC_DEPTH (VC_DEPTH),
      .RVC_DEPTH(RVC_DEPTH)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid ('1),
      .in_sb    ('0),
      .in_data  ('0),
      .ovc      (ovc),
      .va_vc_hot('0),
      .st_vc_hot(st_vc_hot),
      .credit   (credit),
      .answer   (answer),
      .ready    (1'b1),
      .out      (out),
      .circuit  (circuit)
  );

  // Carry flits and credits over a lossless wire
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flit_wire_valid <= '0;
      flit_wire_vc <= '0;
      credit_wire <= '0;
      answer_wire <= '0;
    end else begin
      flit_wire_valid <= {flit_wire_valid[WIRE_DELAY-2:0], out.valid};
      flit_wire_vc <= {flit_wire_vc[WIRE_DELAY-2:0], out.sb.vc};
      credit_wire <= {credit_wire[WIRE_DELAY-2:0], staged_taken ? staged_msg : credit_msg_t'('0)};
      answer_wire <= {answer_wire[WIRE_DELAY-2:0], answer.msg};
    end
  end

  assign credit.msg = credit_wire[WIRE_DELAY-1];

  // Free slots by the pool's rules
  // A RETURN or SHRINK frees an occupied slot, a SHRINK leaves at least one
  // entry, a GROW stays within the ring, and one RECALL per VC is open at a
  // time on a VC with two entries. As in the pool, a VC sends no SHRINK while
  // its RECALL is open.
  always_comb begin
    event_msg = '{op: event_op, vc: event_vc};
    if (rst_n && (event_op != CREDIT_NONE)) begin
      assume (event_vc < VC_W'(NVC));
      assume (event_op inside {CREDIT_RETURN, CREDIT_SHRINK, CREDIT_GROW, CREDIT_RECALL});
      if (event_op inside {CREDIT_RETURN, CREDIT_SHRINK}) assume (occupied[event_vc] != '0);
      if (event_op == CREDIT_SHRINK) begin
        assume (!recall_open[event_vc] && (advertised[event_vc] >= DEPTH_W'(2)));
      end
      if (event_op == CREDIT_GROW) assume (advertised[event_vc] < DEPTH_W'(DEPTH_MAX));
      if (event_op == CREDIT_RECALL) begin
        assume (!recall_open[event_vc] && (advertised[event_vc] >= DEPTH_W'(2)));
      end
    end
  end

  lnc_link_credit #(
      .NVC(NVC)
  ) u_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .dead        (1'b0),
      .in_msg      (event_msg),
      .answer_msg  ('0),
      .staged_valid(staged_valid),
      .staged_msg  (staged_msg),
      .staged_taken(staged_taken),
      .overflow    (overflow)
  );

  assign staged_taken = staged_valid && take_now;

  // Track slots, depths and what is owed to the sender
  for (genvar v = 0; v < NVC; v++) begin : g_vc
    localparam logic [VC_W-1:0] VC = VC_W'(v);
    localparam logic [DEPTH_W-1:0] RESET_DEPTH = DEPTH_W'(vc_is_recovery(
        VC, NUM_VC, NUM_RVC
    ) ? RVC_DEPTH : VC_DEPTH);

    logic arrive;
    logic leave;
    logic made_return;
    logic made_shrink;
    logic made_grow;
    logic used_return;
    logic used_shrink;
    logic used_grow;
    logic used_recall;
    logic made_recall;
    logic yield_taken;

    assign arrive = flit_wire_valid[WIRE_DELAY-1] && (flit_wire_vc[WIRE_DELAY-1] == VC);
    assign made_return = (event_op == CREDIT_RETURN) && (event_vc == VC);
    assign made_shrink = (event_op == CREDIT_SHRINK) && (event_vc == VC);
    assign made_grow = (event_op == CREDIT_GROW) && (event_vc == VC);
    assign leave = made_return || made_shrink;
    assign used_return = (credit.msg.op == CREDIT_RETURN) && (credit.msg.vc == VC);
    assign used_shrink = (credit.msg.op == CREDIT_SHRINK) && (credit.msg.vc == VC);
    assign used_grow = (credit.msg.op == CREDIT_GROW) && (credit.msg.vc == VC);
    assign used_recall = (credit.msg.op == CREDIT_RECALL) && (credit.msg.vc == VC);
    assign made_recall = (event_op == CREDIT_RECALL) && (event_vc == VC);
    assign yield_taken = (answer_wire[WIRE_DELAY-1].op == CREDIT_YIELD)
        && (answer_wire[WIRE_DELAY-1].vc == VC);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        occupied[v] <= '0;
        advertised[v] <= RESET_DEPTH;
        recall_open[v] <= 1'b0;
        recall_depth[v] <= '0;
        owed_credits[v] <= '0;
        owed_depth[v] <= '0;
        flits_in_flight[v] <= '0;
      end else begin
        occupied[v] <= occupied[v] + DEPTH_W'(arrive) - DEPTH_W'(leave);
        advertised[v] <= advertised[v] - DEPTH_W'(made_shrink) + DEPTH_W'(made_grow)
            - DEPTH_W'(yield_taken);
        if (made_recall) begin
          recall_open[v]  <= 1'b1;
          recall_depth[v] <= advertised[v] - DEPTH_W'(made_shrink) + DEPTH_W'(made_grow);
        end else if (yield_taken) begin
          recall_open[v] <= 1'b0;
        end
        owed_credits[v] <= owed_credits[v] + count_t'(made_return || made_grow)
            - count_t'(used_return || used_grow);
        owed_depth[v] <= owed_depth[v] + count_t'(made_grow) - count_t'(made_shrink)
            - count_t'(used_grow) + count_t'(used_shrink);
        flits_in_flight[v] <= flits_in_flight[v] + count_t'(st_vc_hot[v]) - count_t'(arrive);
      end
    end

    // Credits and depth across the link
    always_comb begin
      if (started && rst_n) begin
        a_credit_sum :
        assert (count_t'(u_out.counter[v]) + owed_credits[v] + flits_in_flight[v]
            + yields_in_flight[v] + count_t'(occupied[v]) == count_t'(advertised[v]));
        a_depth_sum :
        assert (count_t'(u_out.depth[v]) + owed_depth[v] + yields_in_flight[v]
            == count_t'(advertised[v]));
        a_recall_order : assert (!used_recall || (u_out.depth[v] == recall_depth[v]));
        a_yield_recalled : assert (!yield_taken || recall_open[v]);
        a_counter_range : assert (u_out.counter[v] <= u_out.depth[v]);
        a_no_overrun : assert (occupied[v] <= advertised[v]);
      end
    end

    // Inductive strengthening
    // Each message still owed sits in the queue, the staging register or
    // the wire, and each flit in flight in the output unit or the wire.
    always_comb begin
      queued_credits[v] = count_t'(u_queue.pending[v].returns);
      queued_depth[v] = count_t'(signed'(u_queue.pending[v].change))
          + count_t'(signed'(u_queue.pending[v].later));
      if (!u_queue.pending[v].change[DEPTH_W]) begin
        queued_credits[v] += count_t'(u_queue.pending[v].change);
      end
      if (!u_queue.pending[v].later[DEPTH_W]) begin
        queued_credits[v] += count_t'(u_queue.pending[v].later);
      end
      queued_recalls[v] = count_t'(u_queue.pending[v].recall) + count_t'(u_out.recall_q[v])
          + count_t'(staged_valid && (staged_msg.vc == VC) && (staged_msg.op == CREDIT_RECALL));
      queued_yields[v] = count_t'(u_out.yield_q[v]);
      for (int k = 0; k < WIRE_DELAY; k++) begin
        queued_recalls[v] += count_t'((credit_wire[k].vc == VC) && (credit_wire[k].op == CREDIT_RECALL));
        queued_yields[v] += count_t'((answer_wire[k].vc == VC) && (answer_wire[k].op == CREDIT_YIELD));
      end
      yields_in_flight[v] = queued_yields[v];

      // Keep two entries at the sender from a RECALL until its credit is given
      recall_prefix[v] = count_t'(u_out.depth[v]);
      given_bound[v] = (queued_yields[v] != 0) ? 2'd1 : 2'd2;
      recall_phase[v] = u_out.recall_q[v];
      shrink_behind[v] = 1'b0;
      recall_prefix_ok[v] = !recall_phase[v] || (recall_prefix[v] >= 2);
      recall_phase[v] |= queued_yields[v] != 0;
      for (int k = WIRE_DELAY - 1; k >= 0; k--) begin
        if (credit_wire[k].vc == VC) begin
          shrink_behind[v] |= recall_phase[v] && (credit_wire[k].op == CREDIT_SHRINK);
          if (credit_wire[k].op == CREDIT_RECALL) recall_phase[v] = 1'b1;
          recall_prefix[v] += count_t'(credit_wire[k].op == CREDIT_GROW);
          recall_prefix[v] -= count_t'(credit_wire[k].op == CREDIT_SHRINK);
          if (recall_phase[v]) recall_prefix_ok[v] &= recall_prefix[v] >= count_t'(given_bound[v]);
        end
      end
      if (staged_valid && (staged_msg.vc == VC)) begin
        shrink_behind[v] |= recall_phase[v] && (staged_msg.op == CREDIT_SHRINK);
        if (staged_msg.op == CREDIT_RECALL) recall_phase[v] = 1'b1;
        recall_prefix[v] += count_t'(staged_msg.op == CREDIT_GROW);
        recall_prefix[v] -= count_t'(staged_msg.op == CREDIT_SHRINK);
        if (recall_phase[v]) recall_prefix_ok[v] &= recall_prefix[v] >= count_t'(given_bound[v]);
      end
      shrink_behind[v] |= recall_phase[v] && u_queue.pending[v].change[DEPTH_W];
      recall_prefix[v] += count_t'(signed'(u_queue.pending[v].change));
      if (u_queue.pending[v].recall) recall_phase[v] = 1'b1;
      shrink_behind[v] |= recall_phase[v] && u_queue.pending[v].later[DEPTH_W];
      if (recall_phase[v]) recall_prefix_ok[v] &= recall_prefix[v] >= count_t'(given_bound[v]);
      recall_prefix[v] += count_t'(signed'(u_queue.pending[v].later));
      if (recall_phase[v]) recall_prefix_ok[v] &= recall_prefix[v] >= count_t'(given_bound[v]);

      // Depth the sender reaches with the changes ahead of a queued RECALL
      recall_ahead_ok[v] = 1'b1;
      ahead_depth[v] = count_t'(u_out.depth[v]);
      for (int k = WIRE_DELAY - 1; k >= 0; k--) begin
        if (credit_wire[k].vc == VC) begin
          if (credit_wire[k].op == CREDIT_RECALL) begin
            recall_ahead_ok[v] = ahead_depth[v] == count_t'(recall_depth[v]);
          end
          ahead_depth[v] += count_t'(credit_wire[k].op == CREDIT_GROW);
          ahead_depth[v] -= count_t'(credit_wire[k].op == CREDIT_SHRINK);
        end
      end
      if (staged_valid && (staged_msg.vc == VC)) begin
        if (staged_msg.op == CREDIT_RECALL) begin
          recall_ahead_ok[v] = ahead_depth[v] == count_t'(recall_depth[v]);
        end
        ahead_depth[v] += count_t'(staged_msg.op == CREDIT_GROW);
        ahead_depth[v] -= count_t'(staged_msg.op == CREDIT_SHRINK);
      end
      if (u_queue.pending[v].recall) begin
        recall_ahead_ok[v] = ahead_depth[v] + count_t'(signed'(u_queue.pending[v].change))
            == count_t'(recall_depth[v]);
      end
      if (staged_valid && (staged_msg.vc == VC)) begin
        queued_credits[v] += count_t'(staged_msg.op inside {CREDIT_RETURN, CREDIT_GROW});
        queued_depth[v] += count_t'(staged_msg.op == CREDIT_GROW);
        queued_depth[v] -= count_t'(staged_msg.op == CREDIT_SHRINK);
      end
      for (int k = 0; k < WIRE_DELAY; k++) begin
        if (credit_wire[k].vc == VC) begin
          queued_credits[v] += count_t'(credit_wire[k].op inside {CREDIT_RETURN, CREDIT_GROW});
          queued_depth[v] += count_t'(credit_wire[k].op == CREDIT_GROW);
          queued_depth[v] -= count_t'(credit_wire[k].op == CREDIT_SHRINK);
        end
      end
      wire_flits[v] = count_t'(u_out.st_valid_q && (u_out.st_vc_q == VC))
          + count_t'(out.valid && (out.sb.vc == VC));
      for (int k = 0; k < WIRE_DELAY; k++) begin
        wire_flits[v] += count_t'(flit_wire_valid[k] && (flit_wire_vc[k] == VC));
      end
      // Keep the sender's depth positive after each message still on its way
      prefix_depth[v] = count_t'(u_out.depth[v]);
      prefix_ok[v] = 1'b1;
      for (int k = WIRE_DELAY - 1; k >= 0; k--) begin
        if (credit_wire[k].vc == VC) begin
          prefix_depth[v] += count_t'(credit_wire[k].op == CREDIT_GROW);
          prefix_depth[v] -= count_t'(credit_wire[k].op == CREDIT_SHRINK);
        end
        prefix_ok[v] &= (prefix_depth[v] >= 1) && (prefix_depth[v] <= count_t'(DEPTH_MAX));
      end
      if (staged_valid && (staged_msg.vc == VC)) begin
        prefix_depth[v] += count_t'(staged_msg.op == CREDIT_GROW);
        prefix_depth[v] -= count_t'(staged_msg.op == CREDIT_SHRINK);
      end
      prefix_ok[v] &= (prefix_depth[v] >= 1) && (prefix_depth[v] <= count_t'(DEPTH_MAX));
      if (started && rst_n) begin
        h_prefix_depth : assert (prefix_ok[v]);
        h_queued_credits : assert (owed_credits[v] == queued_credits[v]);
        h_queued_depth : assert (owed_depth[v] == queued_depth[v]);
        h_in_flight : assert (flits_in_flight[v] == wire_flits[v]);
        h_owed_positive : assert (owed_credits[v] >= 0);
        h_advertised : assert ((advertised[v] != '0) && (advertised[v] <= DEPTH_W'(DEPTH_MAX)));
        h_depth : assert ((u_out.depth[v] != '0) && (u_out.depth[v] <= DEPTH_W'(DEPTH_MAX)));
        h_returns : assert (u_queue.pending[v].returns <= (DEPTH_W + 1)'(DEPTH_MAX));
        h_change :
        assert ((queued_depth[v] <= count_t'(DEPTH_MAX))
            && (queued_depth[v] >= -count_t'(DEPTH_MAX)));
        h_flits : assert (flits_in_flight[v] >= 0);
        h_credit_ok :
        assert (u_out.credit_ok_q[v] == (u_out.counter[v] > DEPTH_W'(u_out.recall_q[v])));
        h_recall_one : assert (queued_recalls[v] + queued_yields[v] == count_t'(recall_open[v]));
        h_recall_ahead : assert (recall_ahead_ok[v]);
        h_recall_prefix : assert (recall_prefix_ok[v]);
        h_shrink_behind : assert (!shrink_behind[v]);
        h_recall_advertised : assert (!recall_open[v] || (advertised[v] >= DEPTH_W'(2)));
        h_later : assert (u_queue.pending[v].recall || (u_queue.pending[v].later == '0));
        h_no_queued_yield : assert (!u_queue.pending[v].yield);
        h_recall_depth :
        assert (!recall_open[v] || (queued_yields[v] != 0) || (count_t'(recall_depth[v]) >= 2));
      end
    end
  end

  // Reach depth changes at the sender and an empty counter
  always_comb begin
    if (started && rst_n) begin
      c_shrink : cover (credit.msg.op == CREDIT_SHRINK);
      c_grow : cover (credit.msg.op == CREDIT_GROW);
      c_recall_held : cover (u_out.recall_q[0] && (u_out.counter[0] == '0));
      c_yield : cover (answer.msg.op == CREDIT_YIELD);
      c_empty : cover (!ovc.credit_ok[0] && (occupied[0] != '0));
    end
  end

  always_comb begin
    if (started && rst_n) begin
      a_queue_room : assert (!overflow);
      h_probe : assert (!u_out.probe_q);
      h_staged : assert (!staged_valid || (staged_msg.op != CREDIT_NONE));
      h_staged_vc : assert (!staged_valid || (staged_msg.vc < VC_W'(NVC)));
      h_out_vc : assert (!out.valid || (out.sb.vc < VC_W'(NVC)));
      h_grant_vc : assert (!u_out.st_valid_q || (u_out.st_vc_q < VC_W'(NVC)));
    end
  end

endmodule
