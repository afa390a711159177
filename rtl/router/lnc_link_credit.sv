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

  // Pending messages of one VC, oldest first
  // Returns of one VC are interchangeable, so only their count is kept. A depth
  // change splits the returns into those sent before it and those after it.
  typedef struct packed {
    logic [COUNT_W-1:0] returns_first;
    credit_op_e         change_first;
    logic [COUNT_W-1:0] returns_second;
    credit_op_e         change_second;
    logic [COUNT_W-1:0] returns_third;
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
    assign sendable[v] = (pending[v].returns_first != '0)
        || (pending[v].change_first != CREDIT_NONE);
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

  always_comb begin
    grant_msg = '0;
    for (int v = 0; v < NVC; v++) begin
      if (grant[v]) begin
        grant_msg.vc = VC_W'(v);
        grant_msg.op = (pending[v].returns_first != '0) ? CREDIT_RETURN : pending[v].change_first;
      end
    end
  end

  // Send a new message at once when nothing waits
  assign bypass = refill && !any_sendable && in_valid;

  // Pop the granted VC, then append the new message
  always_comb begin
    pending_next = pending;
    overflow_vc  = '0;
    for (int v = 0; v < NVC; v++) begin
      if (refill && grant[v]) begin
        if (pending[v].returns_first != '0) begin
          pending_next[v].returns_first = pending[v].returns_first - 1'b1;
        end else begin
          pending_next[v].returns_first  = pending[v].returns_second;
          pending_next[v].change_first   = pending[v].change_second;
          pending_next[v].returns_second = pending[v].returns_third;
          pending_next[v].change_second  = CREDIT_NONE;
          pending_next[v].returns_third  = '0;
        end
      end

      if (in_valid && !bypass && (in_msg.vc == VC_W'(v))) begin
        if (in_msg.op == CREDIT_RETURN) begin
          if (pending_next[v].change_first == CREDIT_NONE) begin
            overflow_vc[v] = pending_next[v].returns_first == '1;
            pending_next[v].returns_first = pending_next[v].returns_first + 1'b1;
          end else if (pending_next[v].change_second == CREDIT_NONE) begin
            overflow_vc[v] = pending_next[v].returns_second == '1;
            pending_next[v].returns_second = pending_next[v].returns_second + 1'b1;
          end else begin
            overflow_vc[v] = pending_next[v].returns_third == '1;
            pending_next[v].returns_third = pending_next[v].returns_third + 1'b1;
          end
        end else if (pending_next[v].change_first == CREDIT_NONE) begin
          pending_next[v].change_first = in_msg.op;
        end else if (pending_next[v].change_second == CREDIT_NONE) begin
          pending_next[v].change_second = in_msg.op;
        end else begin
          overflow_vc[v] = 1'b1;
        end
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
