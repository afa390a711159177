// Candidate search of one probe step

module lnc_probe_search #(
    parameter int unsigned NUM_RVC = lnc_pkg::NUM_RVC_DEFAULT
) (
    input lnc_pkg::coord_t tile,
    input lnc_pkg::coord_t dst,
    input logic in_valid,
    input logic [1:0] in_index,
    input logic [3:0] tried,
    input logic [lnc_pkg::DETOUR_W-1:0] budget,
    input logic [lnc_pkg::TTL_W-1:0] ttl,
    input logic cached_valid,
    input logic [1:0] cached_index,
    input logic [3:0] dead,
    input logic [3:0] dead_end,

    // Recovery VCs of the probe's class at every mesh output
    input logic [3:0][NUM_RVC-1:0] vc_ready,
    input logic [3:0][NUM_RVC-1:0] vc_tag,
    input logic [3:0][NUM_RVC-1:0] vc_held,
    input logic [3:0][NUM_RVC-1:0] vc_same_launch,
    input logic [3:0][NUM_RVC-1:0] vc_same_packet,
    input logic [3:0] claim_valid,
    input logic [3:0] claim_ours,
    input logic [3:0] claim_older,
    input logic [3:0] claim_open,

    output logic taken,
    output logic out_of_ttl,
    output logic [1:0] take_index,
    output logic [$clog2(NUM_RVC+1)-1:0] take_vc,
    output logic take_tag,
    output logic take_productive,
    output logic [3:0] tried_next,
    output logic refused_busy,
    output lnc_pkg::cause_t causes,
    output logic [3:0] claim_set
);
  import lnc_pkg::*;
  import lnc_probe_pkg::*;

  localparam int unsigned KEY_W = 6;
  localparam int unsigned VC_INDEX_W = $clog2(NUM_RVC + 1);

  logic [3:0] productive;
  logic [3:0] candidate;
  logic [3:0] is_dead;
  logic [3:0] over_budget;
  logic [3:0] eligible;
  logic [3:0] looped;
  logic [3:0] available;
  logic [3:0] busy;
  logic [3:0] own_only;
  logic [3:0] grantable;
  logic [3:0][NUM_RVC-1:0] free_vc;
  logic [3:0][KEY_W-1:0] order_key;
  logic [3:0] winner;
  logic [3:0] before_winner;

  assign productive = productive_ports(tile, dst);

  // Classify every mesh port
  for (genvar m = 0; m < 4; m++) begin : g_port
    logic is_y;
    logic backward;

    // A detour turns aside before it turns back
    assign is_y = (m == 0) || (m == 2);
    assign backward = productive[(m+2)%4];
    assign candidate[m] = !tried[m] && !(in_valid && in_index == 2'(m));
    assign is_dead[m] = candidate[m] && (dead[m] || dead_end[m]);
    assign over_budget[m] = candidate[m] && !dead[m] && !dead_end[m] && !productive[m]
        && budget == '0;
    assign eligible[m] = candidate[m] && !dead[m] && !dead_end[m] && (productive[m] || budget != '0);
    assign looped[m] = eligible[m] && (vc_same_launch[m] != '0);

    // A claim keeps one free VC from packets of lower rank than its claimant
    assign grantable[m] = !claim_valid[m] || claim_ours[m] || !claim_older[m] || claim_open[m];
    assign free_vc[m] = grantable[m] ? vc_ready[m] : '0;
    assign available[m] = eligible[m] && !looped[m] && (free_vc[m] != '0);
    assign busy[m] = eligible[m] && !looped[m] && !available[m];
    assign own_only[m] = (vc_held[m] & ~vc_same_packet[m]) == '0;

    // Productive first, then the cached port, then X before Y
    assign order_key[m] = {
      !productive[m], !(cached_valid && cached_index == 2'(m)), backward, is_y, 2'(m)
    };
  end

  // Pick the first available port in candidate order
  always_comb begin
    winner = '0;
    for (int m = 0; m < 4; m++) begin
      logic first;
      first = available[m];
      for (int n = 0; n < 4; n++) begin
        if (n != m && available[n] && order_key[n] < order_key[m]) first = 1'b0;
      end
      winner[m] = first;
    end
  end

  always_comb begin
    before_winner = '1;
    for (int m = 0; m < 4; m++) begin
      if (winner[m]) begin
        for (int n = 0; n < 4; n++) begin
          before_winner[n] = order_key[n] < order_key[m];
        end
      end
    end
  end

  // Take the first free recovery VC of the winner and its lowest free tag
  always_comb begin
    take_index = '0;
    take_vc = '0;
    take_tag = 1'b0;
    take_productive = 1'b0;
    for (int m = 3; m >= 0; m--) begin
      if (winner[m]) begin
        take_index = 2'(m);
        take_productive = productive[m];
        for (int i = NUM_RVC - 1; i >= 0; i--) begin
          if (free_vc[m][i]) begin
            take_vc  = VC_INDEX_W'(i);
            take_tag = vc_tag[m][i];
          end
        end
      end
    end
  end

  assign out_of_ttl = (winner != '0) && ttl == '0;
  assign taken = (winner != '0) && ttl != '0;

  // Refusals met before the winner
  assign tried_next = tried | is_dead | ((looped | busy) & before_winner)
      | (taken ? winner : 4'b0000);
  assign refused_busy = (busy & before_winner) != '0;
  assign causes.ttl = out_of_ttl;
  assign causes.busy = refused_busy;
  assign causes.budget = over_budget != '0;
  assign causes.dead = (is_dead | (looped & before_winner)) != '0;

  // Claim refused ports unless an older packet holds them, and renew an own claim on a grant
  // A grant keeps the claim, because the attempt can still fail and backtrack.
  assign claim_set = (busy & before_winner & ~own_only & ~(claim_valid & ~claim_ours & claim_older))
      | (taken ? winner & claim_valid & claim_ours : 4'b0000);

endmodule
