// Round-robin arbiter

module lnc_rr_arb #(
    parameter int N = 4
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [N-1:0] req,
    input  logic         advance,
    output logic [N-1:0] grant
);

  logic [N-1:0] above_last;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_grant;
  logic [N-1:0] plain_grant;

  // Mark bits above the lowest set bit
  // The prefix OR doubles its span each step, so the depth grows with log N
  // instead of the ripple of an adder.
  function automatic logic [N-1:0] ones_above_lowest(logic [N-1:0] vector);
    logic [N-1:0] result;
    result = vector << 1;
    for (int span = 1; span < N; span *= 2) begin
      result |= result << span;
    end
    return result;
  endfunction

  // Pick lowest set bit
  function automatic logic [N-1:0] lowest_one(logic [N-1:0] vector);
    return vector & ~ones_above_lowest(vector);
  endfunction

  // Prefer requests above the last winner
  assign masked_req = req & above_last;
  assign masked_grant = lowest_one(masked_req);
  assign plain_grant = lowest_one(req);
  assign grant = (masked_req != '0) ? masked_grant : plain_grant;

  // Move pointer past the winner
  // A grant exists exactly when a request does, so the enable tests the
  // requests and stays off the grant's wide OR.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      above_last <= '1;
    end else if (advance && (req != '0)) begin
      above_last <= ones_above_lowest(grant);
    end
  end

endmodule
