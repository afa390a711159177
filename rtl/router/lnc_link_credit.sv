// Link credit queue

module lnc_link_credit #(
    parameter int unsigned NVC = 1 << lnc_pkg::VC_W
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 dead,
    input  lnc_pkg::credit_msg_t in_msg,
    input  lnc_pkg::credit_msg_t answer_msg,
    output logic                 staged_valid,
    output lnc_pkg::credit_msg_t staged_msg,
    input  logic                 staged_taken,
    output logic                 overflow
);
  import lnc_pkg::*;

  localparam int unsigned COUNT_W = DEPTH_W + 1;
  localparam int unsigned CHANGE_W = DEPTH_W + 1;
  localparam logic [CHANGE_W-1:0] CHANGE_MAX = {1'b0, {(CHANGE_W - 1) {1'b1}}};
  localparam logic [CHANGE_W-1:0] CHANGE_MIN = {1'b1, {(CHANGE_W - 1) {1'b0}}};

  // Pending messages of one VC
  // A SHRINK and a GROW of one VC, in either order, act on the sender exactly
  // as one RETURN does, so such a pair is stored as a return. What remains is
  // a count of returns and a signed net depth change (two's complement). A
  // RECALL waits behind the depth change that came before it, and the depth
  // changes that come after it collect in a second net change until it has
  // gone. A YIELD belongs to the opposite direction's VC and has no order.
  typedef struct packed {
    logic [COUNT_W-1:0]  returns;
    logic [CHANGE_W-1:0] change;
    logic                recall;
    logic [CHANGE_W-1:0] later;
    logic                yield;
  } pending_t;

  pending_t [NVC-1:0] pending;
  pending_t [NVC-1:0] pending_next;
  logic [NVC-1:0] sendable;
  logic [NVC-1:0] grant;
  credit_msg_t grant_msg;
  logic any_sendable;
  logic refill;
  logic bypass;
  logic bypass_answer;
  logic in_valid;
  logic answer_valid;
  logic in_queued;
  logic answer_queued;
  logic [NVC-1:0] overflow_vc;

  assign in_valid = (in_msg.op != CREDIT_NONE) && !dead;
  assign answer_valid = (answer_msg.op == CREDIT_YIELD) && !dead;

  // Pick one VC with a message
  for (genvar v = 0; v < NVC; v++) begin : g_sendable
    assign sendable[v] = (pending[v].returns != '0) || (pending[v].change != '0)
        || pending[v].recall || pending[v].yield;
  end

  assign any_sendable = sendable != '0;
  assign refill = !staged_valid || staged_taken;

  lnc_rr_arb #(
      .N(NVC)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (sendable),
      .advance(refill),
      .grant  (grant)
  );

  // Send a YIELD first, then returns, depth changes and the RECALL
  always_comb begin
    grant_msg = '0;
    for (int v = 0; v < NVC; v++) begin
      if (grant[v]) begin
        grant_msg.vc = VC_W'(v);
        if (pending[v].yield) begin
          grant_msg.op = CREDIT_YIELD;
        end else if (pending[v].returns != '0) begin
          grant_msg.op = CREDIT_RETURN;
        end else if (pending[v].change[CHANGE_W-1]) begin
          grant_msg.op = CREDIT_SHRINK;
        end else if (pending[v].change != '0) begin
          grant_msg.op = CREDIT_GROW;
        end else begin
          grant_msg.op = CREDIT_RECALL;
        end
      end
    end
  end

  // Send a new message at once when nothing waits
  // With both inputs valid the answer goes first and the other message queues.
  assign bypass = refill && !any_sendable && (in_valid || answer_valid);
  assign bypass_answer = bypass && answer_valid;
  assign in_queued = in_valid && !(bypass && !answer_valid);
  assign answer_queued = answer_valid && !bypass;

  // Pop the granted VC, then merge the new messages
  always_comb begin
    pending_next = pending;
    overflow_vc  = '0;
    for (int v = 0; v < NVC; v++) begin
      logic lost;
      logic [CHANGE_W-1:0] change;
      logic [COUNT_W-1:0] returns;
      lost = 1'b0;
      change = '0;
      returns = '0;

      if (refill && grant[v]) begin
        if (pending[v].yield) begin
          pending_next[v].yield = 1'b0;
        end else if (pending[v].returns != '0) begin
          pending_next[v].returns = pending[v].returns - 1'b1;
        end else if (pending[v].change[CHANGE_W-1]) begin
          pending_next[v].change = pending[v].change + 1'b1;
        end else if (pending[v].change != '0) begin
          pending_next[v].change = pending[v].change - 1'b1;
        end else begin
          pending_next[v].recall = 1'b0;
          pending_next[v].change = pending[v].later;
          pending_next[v].later  = '0;
        end
      end

      if (in_queued && (in_msg.vc == VC_W'(v))) begin
        case (in_msg.op)
          CREDIT_SHRINK, CREDIT_GROW: begin
            change  = pending_next[v].recall ? pending_next[v].later : pending_next[v].change;
            returns = pending_next[v].returns;
            if (in_msg.op == CREDIT_SHRINK) begin
              if (change[CHANGE_W-1] || (change == '0)) begin
                lost = change == CHANGE_MIN;
              end else begin
                lost = returns == '1;
                returns = returns + 1'b1;
              end
              change = change - 1'b1;
            end else begin
              if (!change[CHANGE_W-1]) begin
                lost = change == CHANGE_MAX;
              end else begin
                lost = returns == '1;
                returns = returns + 1'b1;
              end
              change = change + 1'b1;
            end
            pending_next[v].returns = returns;
            if (pending_next[v].recall) begin
              pending_next[v].later = change;
            end else begin
              pending_next[v].change = change;
            end
          end
          CREDIT_RECALL: begin
            lost = pending_next[v].recall;
            pending_next[v].recall = 1'b1;
          end
          default: begin
            lost = pending_next[v].returns == '1;
            pending_next[v].returns = pending_next[v].returns + 1'b1;
          end
        endcase
      end

      if (answer_queued && (answer_msg.vc == VC_W'(v))) begin
        lost = lost || pending_next[v].yield;
        pending_next[v].yield = 1'b1;
      end

      overflow_vc[v] = lost;
    end
  end

  // Flag a lost message
  assign overflow = (overflow_vc != '0) || (in_valid && (int'(in_msg.vc) >= NVC))
      || (answer_valid && (int'(answer_msg.vc) >= NVC));

  always_ff @(posedge clk) begin
    if (!rst_n || dead) begin
      pending <= '0;
    end else begin
      pending <= pending_next;
    end
  end

  // Stage the next message
  always_ff @(posedge clk) begin
    if (!rst_n || dead) begin
      staged_valid <= 1'b0;
      staged_msg   <= '0;
    end else if (refill) begin
      if (any_sendable) begin
        staged_valid <= 1'b1;
        staged_msg   <= grant_msg;
      end else begin
        staged_valid <= bypass;
        staged_msg   <= bypass_answer ? answer_msg : (bypass ? in_msg : '0);
      end
    end
  end

endmodule
