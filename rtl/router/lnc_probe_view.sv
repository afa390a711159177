// Record view and candidate VCs of one probe pipeline step

module lnc_probe_view #(
    parameter int unsigned NUM_RVC = lnc_pkg::NUM_RVC_DEFAULT,
    localparam int unsigned NRV = lnc_pkg::NUM_CLASSES * NUM_RVC,
    localparam int unsigned NREC_IN = lnc_pkg::NUM_MESH_PORTS * NRV * lnc_probe_pkg::CIRCUIT_TAGS,
    localparam int unsigned NOVC = lnc_pkg::NUM_PORTS * NRV * lnc_probe_pkg::CIRCUIT_TAGS
) (
    input logic [3:0] dead,

    // Event and the record as stage 3 prepared it
    input lnc_probe_pkg::event_e kind,
    input lnc_probe_pkg::rec_t step_view,
    input logic rec_class,
    input logic out_committed,

    // Output VC tables
    input lnc_probe_pkg::ovc_t [NOVC-1:0] table_out,
    input logic [NOVC-1:0] credit_full,
    input logic [NOVC-1:0] tail_sent,
    input lnc_probe_pkg::claim_t [lnc_pkg::NUM_PORTS-1:0][lnc_pkg::NUM_CLASSES-1:0] claim,

    // Record as the event sees it
    output lnc_probe_pkg::rec_t view,

    // Recovery VCs of the record's class at every mesh port
    output logic [3:0][NUM_RVC-1:0] vc_ready,
    output logic [3:0][NUM_RVC-1:0] vc_tag,
    output logic [3:0][NUM_RVC-1:0] vc_held,
    output logic [3:0][NUM_RVC-1:0] vc_same_launch,
    output logic [3:0][NUM_RVC-1:0] vc_same_packet,
    output logic [3:0] claim_valid,
    output logic [3:0] claim_ours,
    output logic [3:0] claim_older,
    output logic [3:0] claim_open,
    output logic [3:0] port_local_busy,

    // Local recovery VCs at the destination
    output logic [NUM_RVC-1:0] local_ready,
    output logic [NUM_RVC-1:0] local_tag,
    output logic [NUM_RVC-1:0] local_foreign,
    output logic local_grantable,
    output logic local_claim_ours,
    output logic local_claim_older
);
  import lnc_pkg::*;
  import lnc_probe_pkg::*;

  logic [3:0][NUM_RVC-1:0] vc_local;
  logic [3:0][NUM_RVC-1:0] vc_claimant;
  logic [NUM_RVC-1:0] local_claimant;
  logic local_open;

  // Tell whether at least two VCs of a set are free
  function automatic logic two_free(logic [NUM_RVC-1:0] ready);
    logic one;
    logic two;
    one = 1'b0;
    two = 1'b0;
    for (int i = 0; i < NUM_RVC; i++) begin
      two = two || (one && ready[i]);
      one = one || ready[i];
    end
    return two;
  endfunction

  // Mark the hop of a dead output link as refused
  always_comb begin
    view = step_view;
    if (kind == EV_DEAD && !out_committed) begin
      view.causes.dead = 1'b1;
      view.out_valid   = 1'b0;
    end
  end

  // Recovery VCs of the probe's class at every mesh port
  // A VC takes a new circuit when no entry of it owns data, a tag is free and
  // every credit is back. The new circuit takes the lowest free tag.
  for (genvar m = 0; m < 4; m++) begin : g_port
    for (genvar i = 0; i < NUM_RVC; i++) begin : g_vc
      localparam int unsigned E0 = ((m + 1) * NRV + i) * CIRCUIT_TAGS;
      localparam int unsigned E1 = ((m + 1) * NRV + NUM_RVC + i) * CIRCUIT_TAGS;
      // Only the owner, launch, source and flags of an entry are read.
      /* verilator lint_off UNUSEDSIGNAL */
      ovc_t [CIRCUIT_TAGS-1:0] entry;
      /* verilator lint_on UNUSEDSIGNAL */
      logic [CIRCUIT_TAGS-1:0] sent;
      logic credit;
      logic [CIRCUIT_TAGS-1:0] valid;
      logic [CIRCUIT_TAGS-1:0] same_packet;
      logic [CIRCUIT_TAGS-1:0] same_launch;
      logic [CIRCUIT_TAGS-1:0] foreign_router;
      logic [CIRCUIT_TAGS-1:0] claimant;
      for (genvar t = 0; t < CIRCUIT_TAGS; t++) begin : g_tag
        assign entry[t] = rec_class ? table_out[E1+t] : table_out[E0+t];
        assign sent[t] = rec_class ? tail_sent[E1+t] : tail_sent[E0+t];
        assign valid[t] = entry[t].valid;
        assign same_packet[t] = entry[t].valid && entry[t].owner == view.owner;
        // Count only an uncompleted hop of the same launch as a loop
        assign same_launch[t] = same_packet[t] && entry[t].launch_seq == view.launch_seq
            && !entry[t].cpl;
        assign foreign_router[t] = entry[t].valid && entry[t].src < REC_W'(NREC_IN);
        assign claimant[t] = entry[t].valid && entry[t].owner == claim[m+1][rec_class].owner;
      end
      assign credit = rec_class ? credit_full[E1] : credit_full[E0];
      assign vc_ready[m][i] = (valid & ~sent) == '0 && valid != '1 && credit;
      assign vc_tag[m][i] = valid[0];
      assign vc_held[m][i] = valid != '0;
      assign vc_same_packet[m][i] = valid != '0 && (valid & ~same_packet) == '0;
      assign vc_same_launch[m][i] = same_launch != '0;
      assign vc_local[m][i] = !vc_ready[m][i] && foreign_router == '0;
      assign vc_claimant[m][i] = claimant != '0;
    end
    assign port_local_busy[m] = dead[m] || (vc_local[m] == '1
        && !(claim_valid[m] && !claim_ours[m] && claim_older[m]));
    assign claim_valid[m] = claim[m+1][rec_class].valid;
    assign claim_ours[m] = claim[m+1][rec_class].owner == view.owner;
    assign claim_older[m] = rank_of(
        claim[m+1][rec_class].age, claim[m+1][rec_class].owner
    ) > rank_of(
        view.age, view.owner
    );

    // A claim keeps one free VC only while its claimant holds none of the port
    assign claim_open[m] = two_free(vc_ready[m]) || vc_claimant[m] != '0;
  end

  for (genvar i = 0; i < NUM_RVC; i++) begin : g_local
    localparam int unsigned E0 = i * CIRCUIT_TAGS;
    localparam int unsigned E1 = (NUM_RVC + i) * CIRCUIT_TAGS;
    // Only the owner and valid bit of an entry are read.
    /* verilator lint_off UNUSEDSIGNAL */
    ovc_t [CIRCUIT_TAGS-1:0] entry;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [CIRCUIT_TAGS-1:0] sent;
    logic credit;
    logic [CIRCUIT_TAGS-1:0] valid;
    logic [CIRCUIT_TAGS-1:0] foreign;
    logic [CIRCUIT_TAGS-1:0] claimant;
    for (genvar t = 0; t < CIRCUIT_TAGS; t++) begin : g_tag
      assign entry[t] = rec_class ? table_out[E1+t] : table_out[E0+t];
      assign sent[t] = rec_class ? tail_sent[E1+t] : tail_sent[E0+t];
      assign valid[t] = entry[t].valid;
      assign foreign[t] = entry[t].valid && entry[t].owner != view.owner;
      assign claimant[t] = entry[t].valid && entry[t].owner == claim[PORT_LOCAL][rec_class].owner;
    end
    assign credit = rec_class ? credit_full[E1] : credit_full[E0];
    assign local_ready[i] = (valid & ~sent) == '0 && valid != '1 && credit;
    assign local_tag[i] = valid[0];
    assign local_foreign[i] = foreign != '0;
    assign local_claimant[i] = claimant != '0;
  end

  assign local_claim_older = rank_of(
      claim[PORT_LOCAL][rec_class].age, claim[PORT_LOCAL][rec_class].owner
  ) > rank_of(
      view.age, view.owner
  );
  assign local_claim_ours = claim[PORT_LOCAL][rec_class].owner == view.owner;
  assign local_open = two_free(local_ready) || local_claimant != '0;
  assign local_grantable = !claim[PORT_LOCAL][rec_class].valid || local_claim_ours
      || !local_claim_older || local_open;

endmodule
