// Claims and backoff of the probe unit

module lnc_probe_claim #(
    parameter int unsigned STEP_WAIT
) (
    input logic clk,
    input logic rst_n,
    input logic [lnc_pkg::TTL_W-1:0] probe_ttl,
    input logic [7:0] backoff_limit,
    input logic fire,
    input logic [lnc_pkg::NUM_PORTS-1:0] claim_set,
    input logic [lnc_pkg::NUM_PORTS-1:0] claim_clear,
    input logic claim_class,
    input lnc_probe_pkg::claim_t claim_data,
    output lnc_probe_pkg::claim_t [lnc_pkg::NUM_PORTS-1:0][lnc_pkg::NUM_CLASSES-1:0] claim,
    output logic [lnc_pkg::NUM_PORTS-1:0][lnc_pkg::NUM_CLASSES-1:0][lnc_probe_pkg::BACKOFF_W-1:0]
        claim_timer,
    output logic [lnc_probe_pkg::BACKOFF_W-1:0] backoff_seed
);
  import lnc_pkg::*;
  import lnc_probe_pkg::*;

  logic [15:0] lfsr;
  logic [BACKOFF_W-1:0] claim_timeout;

  // Hold a claim past the claimant's longest interval between two steps at the port
  assign claim_timeout = claim_timeout_of(probe_ttl, backoff_limit, BACKOFF_W'(STEP_WAIT));

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
      logic here;
      assign here = fire && claim_class == 1'(c);

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          claim[p][c] <= '0;
          claim_timer[p][c] <= '0;
        end else if (here && claim_clear[p]) begin
          claim[p][c] <= '0;
        end else if (here && claim_set[p]) begin
          claim[p][c] <= claim_data;
          claim_timer[p][c] <= claim_timeout;
        end else if (claim[p][c].valid) begin
          if (claim_timer[p][c] == '0) begin
            claim[p][c].valid <= 1'b0;
          end else begin
            claim_timer[p][c] <= claim_timer[p][c] - 1'b1;
          end
        end
      end
    end
  end

  // Scale a free-running LFSR into 1 to BACKOFF_LIMIT with a small product
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lfsr <= 16'hACE1;
      backoff_seed <= BACKOFF_W'(1);
    end else begin
      lfsr <= {lfsr[14:0], lfsr[15] ^ lfsr[13] ^ lfsr[12] ^ lfsr[10]};
      backoff_seed <= BACKOFF_W'((16'(lfsr[7:0]) * 16'(backoff_limit)) >> 8) + 1'b1;
    end
  end

endmodule
