// Arbiter grant proof harness

module lnc_arb_formal #(
    parameter int N = 5,
    parameter int CLASS_W = 2
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic [N-1:0]              req,
    input logic [N-1:0][CLASS_W-1:0] req_class,
    input logic                      advance
);

  logic [N-1:0] rr_grant;
  logic [N-1:0] prio_grant;
  logic [CLASS_W-1:0] prio_class;
  logic started;

  lnc_rr_arb #(
      .N(N)
  ) u_rr (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (req),
      .advance(advance),
      .grant  (rr_grant)
  );

  lnc_prio_rr_arb #(
      .N      (N),
      .CLASS_W(CLASS_W)
  ) u_prio (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (req),
      .req_class  (req_class),
      .advance    (advance),
      .grant      (prio_grant),
      .grant_class(prio_class)
  );

  // Start from reset
  initial started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Grants
  always_comb begin
    if (started && rst_n) begin
      a_rr_one_hot : assert ((rr_grant & (rr_grant - 1'b1)) == '0);
      a_rr_requested : assert ((rr_grant & ~req) == '0);
      a_rr_work : assert ((req == '0) || (rr_grant != '0));
      a_prio_one_hot : assert ((prio_grant & (prio_grant - 1'b1)) == '0);
      a_prio_requested : assert ((prio_grant & ~req) == '0);
      a_prio_work : assert ((req == '0) || (prio_grant != '0));
    end
  end

endmodule
