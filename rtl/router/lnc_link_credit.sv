// Link credit queue

module lnc_link_credit #(
    parameter int unsigned NVC = 1 << lnc_pkg::VC_W
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 dead,
    input  lnc_pkg::credit_msg_t in_msg,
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
  // a count of returns and a signed net depth change (two's complement).
  typedef struct packed {
    logic [COUNT_W-1:0]  returns;
    logic [CHANGE_W-1:0] change;
  } pending_t;

  pending_t [NVC-1:0] pending;
  pending_t [NVC-1:0] pending_next;
  logic [NVC-1:0] sendable;
  logic [NVC-1:0] grant;
  credit_msg_t grant_msg;
  logic any_sendable;
  logic refill;
  logic bypass;
  logic in_valid;
  logic [NVC-1:0] overflow_vc;

  assign in_valid = (in_msg.op != CREDIT_NONE) && !dead;

  // Pick one VC with a message
  for (genvar v = 0; v < NVC; v++) begin : g_sendable
    assign sendable[v] = (pending[v].returns != '0) || (pending[v].change != '0);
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

  // Send returns ahead of depth changes
  always_comb begin
    grant_msg = '0;
    for (int v = 0; v < NVC; v++) begin
      if (grant[v]) begin
        grant_msg.vc = VC_W'(v);
        if (pending[v].returns != '0) begin
          grant_msg.op = CREDIT_RETURN;
        end else if (pending[v].change[CHANGE_W-1]) begin
          grant_msg.op = CREDIT_SHRINK;
        end else begin
          grant_msg.op = CREDIT_GROW;
        end
      end
    end
  end

  // Send a new message at once when nothing waits
  assign bypass = refill && !any_sendable && in_valid;

  // Pop the granted VC, then merge the new message
  always_comb begin
    pending_next = pending;
    overflow_vc  = '0;
    for (int v = 0; v < NVC; v++) begin
      if (refill && grant[v]) begin
        if (pending[v].returns != '0) begin
          pending_next[v].returns = pending[v].returns - 1'b1;
        end else if (pending[v].change[CHANGE_W-1]) begin
          pending_next[v].change = pending[v].change + 1'b1;
        end else begin
          pending_next[v].change = pending[v].change - 1'b1;
        end
      end

      if (in_valid && !bypass && (in_msg.vc == VC_W'(v))) begin
        case (in_msg.op)
          CREDIT_SHRINK: begin
            if (pending_next[v].change[CHANGE_W-1] || (pending_next[v].change == '0)) begin
              overflow_vc[v] = pending_next[v].change == CHANGE_MIN;
              pending_next[v].change = pending_next[v].change - 1'b1;
            end else begin
              overflow_vc[v] = pending_next[v].returns == '1;
              pending_next[v].change = pending_next[v].change - 1'b1;
              pending_next[v].returns = pending_next[v].returns + 1'b1;
            end
          end
          CREDIT_GROW: begin
            if (!pending_next[v].change[CHANGE_W-1]) begin
              overflow_vc[v] = pending_next[v].change == CHANGE_MAX;
              pending_next[v].change = pending_next[v].change + 1'b1;
            end else begin
              overflow_vc[v] = pending_next[v].returns == '1;
              pending_next[v].change = pending_next[v].change + 1'b1;
              pending_next[v].returns = pending_next[v].returns + 1'b1;
            end
          end
          default: begin
            overflow_vc[v] = pending_next[v].returns == '1;
            pending_next[v].returns = pending_next[v].returns + 1'b1;
          end
        endcase
      end
    end
  end

  // Flag a lost message
  assign overflow = (overflow_vc != '0) || (in_valid && (int'(in_msg.vc) >= NVC));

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
        staged_msg   <= bypass ? in_msg : '0;
      end
    end
  end

endmodule
