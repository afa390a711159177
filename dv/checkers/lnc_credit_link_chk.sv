// Credit invariant of one link direction

module lnc_credit_link_chk #(
    parameter int unsigned NVC = 10,
    parameter string LINK = "link"
) (
    input logic clk,
    input logic rst_n,
    input logic enable,

    // Sender output unit
    input logic [NVC-1:0]                       granted,
    input logic [NVC-1:0]                       returned,
    input logic [NVC-1:0]                       grown,
    input logic [NVC-1:0]                       given,
    input logic [NVC-1:0][lnc_pkg::DEPTH_W-1:0] counter,

    // Receiver input pool
    input logic                 [          NVC-1:0]                       written,
    input logic                 [          NVC-1:0][lnc_pkg::DEPTH_W-1:0] occupied,
    input logic                 [          NVC-1:0][lnc_pkg::DEPTH_W-1:0] depth,
    input lnc_pkg::credit_msg_t                                           message,
    input logic                                                           yield_valid,
    input logic                 [lnc_pkg::VC_W-1:0]                       yield_vc
);
  import lnc_pkg::*;

  // Count failures for the testbench summary
  int unsigned failures;

  initial failures = 0;

  // Count flits and credits that left one end and have not reached the other
  int sent[NVC];
  int arrived[NVC];
  int issued[NVC];
  int applied[NVC];
  int yielded[NVC];
  int taken[NVC];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int v = 0; v < NVC; v++) begin
        sent[v] <= 0;
        arrived[v] <= 0;
        issued[v] <= 0;
        applied[v] <= 0;
        yielded[v] <= 0;
        taken[v] <= 0;
      end
    end else begin
      for (int v = 0; v < NVC; v++) begin
        sent[v] <= sent[v] + int'(granted[v]);
        arrived[v] <= arrived[v] + int'(written[v]);
        issued[v] <= issued[v] + int'(credit_back(v));
        applied[v] <= applied[v] + int'(returned[v] || grown[v]);
        yielded[v] <= yielded[v] + int'(given[v]);
        taken[v] <= taken[v] + int'(yield_valid && (yield_vc == VC_W'(v)));
      end
    end
  end

  // A RETURN or GROW gives the sender one credit; a SHRINK gives none
  function automatic logic credit_back(int v);
    return (message.vc == VC_W'(v))
        && ((message.op == CREDIT_RETURN) || (message.op == CREDIT_GROW));
  endfunction

  // Mark the message of a freed slot
  function automatic logic slot_freed(int v);
    return (message.vc == VC_W'(v))
        && ((message.op == CREDIT_RETURN) || (message.op == CREDIT_SHRINK));
  endfunction

  // Check every VC of the link
  // The message of this cycle left with the free that lowered the occupancy,
  // while the pool's depth takes up a SHRINK or GROW only at the next edge.
  // A freed slot's message therefore counts as one credit in flight in its
  // own cycle, and a GROW counts once the depth has risen. A recalled credit
  // that the sender gave back counts as one credit in flight until the pool
  // has taken its YIELD, which lowers the depth at the same edge.
  for (genvar v = 0; v < NVC; v++) begin : g_vc
    int in_flight_flits;
    int in_flight_credits;
    int in_flight_yields;

    assign in_flight_flits   = sent[v] - arrived[v];
    assign in_flight_credits = issued[v] + int'(slot_freed(v)) - applied[v];
    assign in_flight_yields  = yielded[v] - taken[v];

    a_credit_invariant :
    assert property (@(posedge clk) disable iff (!rst_n || !enable)
        int'(counter[v]) + in_flight_flits + in_flight_credits + in_flight_yields
          + int'(occupied[v]) == int'(depth[v]))
    else begin
      failures++;
      $error(
          "%s VC %0d: credits %0d + flits in flight %0d + credits in flight %0d + YIELDs in flight %0d + occupied %0d != depth %0d",
          LINK, v, counter[v], in_flight_flits, in_flight_credits, in_flight_yields, occupied[v],
          depth[v]);
    end

    a_counter_in_range :
    assert property (@(posedge clk) disable iff (!rst_n || !enable)
        in_flight_flits >= 0 && in_flight_credits >= 0 && in_flight_yields >= 0
          && in_flight_yields <= 1)
    else begin
      failures++;
      $error("%s VC %0d: counts out of range", LINK, v);
    end
  end

endmodule
