// Claim and backoff checker

module lnc_probe_claim_chk #(
    parameter int unsigned STEP_WAIT
) (
    // A checker reads only the fields and bits that its rules need.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic rst_n,
    input logic [lnc_pkg::TTL_W-1:0] probe_ttl,
    input logic [7:0] backoff_limit,
    input logic fire,
    input logic [lnc_pkg::NUM_PORTS-1:0] claim_set,
    input logic [lnc_pkg::NUM_PORTS-1:0] claim_clear,
    input logic claim_class,
    input lnc_probe_pkg::claim_t claim_data,
    input lnc_probe_pkg::claim_t [lnc_pkg::NUM_PORTS-1:0][lnc_pkg::NUM_CLASSES-1:0] claim,
    input logic [lnc_pkg::NUM_PORTS-1:0][lnc_pkg::NUM_CLASSES-1:0][lnc_probe_pkg::BACKOFF_W-1:0]
        claim_timer,
    input logic [lnc_probe_pkg::BACKOFF_W-1:0] backoff_seed
    /* verilator lint_on UNUSEDSIGNAL */
);
  import lnc_probe_pkg::*;

  // One step either sets or clears the claim of a port
  a_claim_one_way :
  assert property (@(posedge clk) disable iff (!rst_n) fire |-> (claim_set & claim_clear) == '0)
  else $error("claim set and cleared at once");

  for (genvar p = 0; p < lnc_pkg::NUM_PORTS; p++) begin : g_port
    for (genvar c = 0; c < lnc_pkg::NUM_CLASSES; c++) begin : g_class
      logic load;
      logic [BACKOFF_W-1:0] loaded_timeout;

      // Keep the timeout of the budgets at the last load
      // ROUTE_CFG can be written while a claim is held, and the running timer
      // keeps the value it was loaded with.
      assign load = fire && claim_class == 1'(c) && claim_set[p] && !claim_clear[p];

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          loaded_timeout <= '0;
        end else if (load) begin
          loaded_timeout <= claim_timeout_of(probe_ttl, backoff_limit, BACKOFF_W'(STEP_WAIT));
        end
      end

      a_claim_load :
      assert property (@(posedge clk) disable iff (!rst_n)
          load |=> claim_timer[p][c] == loaded_timeout)
      else $error("claim of port %0d class %0d not loaded with the timeout", p, c);

      a_claim_timeout :
      assert property (@(posedge clk) disable iff (!rst_n)
          claim[p][c].valid |-> claim_timer[p][c] <= loaded_timeout)
      else
        $error(
            "claim timer of port %0d class %0d past the timeout %0d of its load",
            p,
            c,
            loaded_timeout
        );

      // Only a packet of higher rank replaces a claim
      a_claim_order :
      assert property (@(posedge clk) disable iff (!rst_n)
          fire && claim_set[p] && !claim_clear[p] && claim_class == 1'(c) && claim[p][c].valid
            && claim_data.owner != claim[p][c].owner
            |-> rank_of(
          claim_data.age, claim_data.owner
      ) > rank_of(
          claim[p][c].age, claim[p][c].owner
      ))
      else $error("claim of port %0d class %0d replaced by a lower rank", p, c);
    end
  end

  // Outlast the longest interval between two steps of one packet at one port
  // The interval is taken with the pipeline's wait for the next launch step.
  a_claim_outlasts :
  assert property (@(posedge clk) disable iff (!rst_n) claim_timeout_of(
      probe_ttl, backoff_limit, lnc_probe_pkg::BACKOFF_W'(STEP_WAIT)
  ) > port_interval_of(
      probe_ttl, backoff_limit
  ) + lnc_probe_pkg::BACKOFF_W'(STEP_WAIT))
  else $error("claim timeout within the port interval");

  // Keep the first backoff within 1 to BACKOFF_LIMIT
  // The seed is registered from the previous cycle's limit, so a register write
  // that lowers the limit is checked against the limit the seed was made from.
  a_seed_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      ##1 backoff_seed >= BACKOFF_W'(1)
      && backoff_seed <= BACKOFF_W'($past(
      backoff_limit
  )) + BACKOFF_W'(1))
  else $error("backoff seed %0d outside 1 to the limit", backoff_seed);
endmodule
