// Slot pool credit channel

module lnc_ibuf_credit
  import lnc_pkg::*;
#(
    parameter int unsigned NVC = NUM_CLASSES * (NUM_VC_DEFAULT + NUM_RVC_DEFAULT),
    parameter logic [NVC-1:0][DEPTH_W-1:0] NOMINAL = '0,
    parameter bit RECALL = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input  logic [NVC-1:0] read_free_request,
    input  logic [NVC-1:0] free_pending,
    output logic [NVC-1:0] free_grant,

    input  logic            grow_request,
    input  logic [VC_W-1:0] grow_vc,
    input  logic [ NVC-1:0] shrink_request,
    output logic            shrink_sent,

    input  logic                   recall_start,
    input  logic        [VC_W-1:0] recall_start_vc,
    input  logic                   recall_withdraw,
    input  logic                   recall_wanted,
    input  credit_msg_t            answer_msg,
    output logic                   recall_busy,
    output logic        [ NVC-1:0] recall_hot,
    output logic                   recall_lent,
    output logic        [VC_W-1:0] recall_vc,
    output logic                   yield_valid,

    output credit_msg_t                        credit_msg,
    output logic        [NVC-1:0][DEPTH_W-1:0] depth
);

  typedef logic [NVC-1:0][DEPTH_W-1:0] depths_t;

  // Recall state
  logic recall_open_q;
  logic recall_unsent_q;
  logic giveback_q;
  logic [VC_W-1:0] recall_vc_q;
  logic yield_q;

  // Channel
  credit_msg_t credit_q;
  credit_msg_t credit_d;
  depths_t depth_q;
  logic [NVC-1:0] release_grant;
  logic [NVC-1:0] shrink_armed;
  logic release_any;
  logic giveback_go;
  logic recall_go;
  logic channel_taken;

  // Register the answer of the sender
  // A YIELD is taken one cycle after it arrives, so the late link checks
  // reach one flop instead of the sequencer.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      yield_q <= 1'b0;
    end else begin
      yield_q <= RECALL && recall_open_q && !recall_unsent_q
          && (answer_msg.op == CREDIT_YIELD) && (answer_msg.vc == recall_vc_q);
    end
  end

  // Lend the recalled credit or give it back
  // The take uses the credit when it still waits for a lender and no SHRINK
  // lends in the same cycle. Otherwise a GROW gives it back.
  assign recall_lent = yield_q && recall_wanted && !shrink_sent;
  assign yield_valid = yield_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recall_open_q <= 1'b0;
      recall_unsent_q <= 1'b0;
      giveback_q <= 1'b0;
      recall_vc_q <= '0;
    end else begin
      if (recall_start && RECALL) begin
        recall_open_q <= 1'b1;
        recall_unsent_q <= 1'b1;
        recall_vc_q <= recall_start_vc;
      end else if (recall_withdraw && recall_unsent_q) begin
        recall_open_q   <= 1'b0;
        recall_unsent_q <= 1'b0;
      end else if (recall_go) begin
        recall_unsent_q <= 1'b0;
      end
      if (yield_q) begin
        recall_open_q <= 1'b0;
        giveback_q <= !recall_lent;
      end else if (giveback_go) begin
        giveback_q <= 1'b0;
      end
    end
  end

  assign recall_busy = recall_open_q || giveback_q;
  assign recall_vc   = recall_vc_q;

  always_comb begin
    recall_hot = '0;
    recall_hot[recall_vc_q] = recall_busy;
  end

  // Share the channel
  // A GROW goes first, then a recalled credit given back, the RECALL, the
  // oldest waiting free of the VCs in turn, and last the free of this cycle's
  // read. A read that finds the channel taken frees its slot later, so no
  // credit is lost and one message leaves per cycle.
  assign giveback_go = giveback_q && !grow_request;
  assign recall_go = recall_unsent_q && !grow_request && !giveback_q && !recall_withdraw;
  assign channel_taken = grow_request || giveback_q || recall_go;
  assign release_any = free_pending != '0;

  lnc_rr_arb #(
      .N(NVC)
  ) u_release_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (free_pending),
      .advance(release_any && !channel_taken),
      .grant  (release_grant)
  );

  always_comb begin
    if (channel_taken) begin
      free_grant = '0;
    end else if (release_any) begin
      free_grant = release_grant;
    end else begin
      free_grant = read_free_request;
    end
  end

  // Withhold one credit per take
  // Every VC that can lend is armed, and the first freed credit among them
  // becomes the SHRINK. The flags clear from the message register, off the
  // grant path, so a SHRINK in the register masks them for the cycle until
  // then, and so does a recalled credit that lends.
  assign shrink_sent = credit_q.op == CREDIT_SHRINK;

  always_comb begin
    for (int unsigned v = 0; v < NVC; v++) begin
      shrink_armed[v] = shrink_request[v] && !shrink_sent && !recall_lent;
    end
  end

  // Encode the waiting free and the read's free apart, and choose at the end
  // Both are one-hot, so each bit of the VC number is an OR of the grants that
  // have it set. The read's free follows the allocator's late grant and passes
  // only its own OR and the last choice.
  logic [VC_W-1:0] release_vc;
  logic [VC_W-1:0] read_vc;
  logic release_shrink;
  logic read_shrink;
  logic read_any;

  always_comb begin
    release_vc = '0;
    read_vc = '0;
    for (int unsigned b = 0; b < VC_W; b++) begin
      for (int unsigned v = 0; v < NVC; v++) begin
        if (((v >> b) & 1) != 0) begin
          release_vc[b] = release_vc[b] | release_grant[v];
          read_vc[b] = read_vc[b] | read_free_request[v];
        end
      end
    end
    release_shrink = (release_grant & shrink_armed) != '0;
    read_shrink = (read_free_request & shrink_armed) != '0;
    read_any = read_free_request != '0;
  end

  always_comb begin
    credit_d.op = CREDIT_NONE;
    credit_d.vc = '0;
    if (grow_request) begin
      credit_d.op = CREDIT_GROW;
      credit_d.vc = grow_vc;
    end else if (giveback_q) begin
      credit_d.op = CREDIT_GROW;
      credit_d.vc = recall_vc_q;
    end else if (recall_go) begin
      credit_d.op = CREDIT_RECALL;
      credit_d.vc = recall_vc_q;
    end else if (release_any) begin
      credit_d.op = release_shrink ? CREDIT_SHRINK : CREDIT_RETURN;
      credit_d.vc = release_vc;
    end else if (read_any) begin
      credit_d.op = read_shrink ? CREDIT_SHRINK : CREDIT_RETURN;
      credit_d.vc = read_vc;
    end
  end

  // Apply depth changes
  // The message leaves late in the cycle of the read grant, so the advertised
  // depth follows one cycle later, together with the sender's view of it. A
  // YIELD lowers it in the cycle after it is taken.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit_q <= '{op: CREDIT_NONE, vc: '0};
      depth_q  <= NOMINAL;
    end else begin
      credit_q <= credit_d;
      for (int unsigned v = 0; v < NVC; v++) begin
        depth_q[v] <= depth_q[v]
            + DEPTH_W'((credit_q.vc == VC_W'(v)) && (credit_q.op == CREDIT_GROW))
            - DEPTH_W'((credit_q.vc == VC_W'(v)) && (credit_q.op == CREDIT_SHRINK))
            - DEPTH_W'(yield_q && (recall_vc_q == VC_W'(v)));
      end
    end
  end

  assign credit_msg = credit_q;
  assign depth = depth_q;

endmodule
