// Record view and candidate VCs of one probe pipeline step

module lnc_probe_view #(
    parameter int unsigned NUM_RVC = lnc_pkg::NUM_RVC_DEFAULT,
    localparam int unsigned NRV = lnc_pkg::NUM_CLASSES * NUM_RVC,
    localparam int unsigned NREC_IN = lnc_pkg::NUM_MESH_PORTS * NRV,
    localparam int unsigned NOVC = lnc_pkg::NUM_PORTS * NRV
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
    input lnc_probe_pkg::claim_t [lnc_pkg::NUM_PORTS-1:0][lnc_pkg::NUM_CLASSES-1:0] claim,

    // Record as the event sees it
    output lnc_probe_pkg::rec_t view,

    // Recovery VCs of the record's class at every mesh port
    output logic [3:0][NUM_RVC-1:0] vc_ready,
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
    output logic [NUM_RVC-1:0] local_foreign,
    output logic local_grantable,
    output logic local_claim_ours,
    output logic local_claim_older
);
  import lnc_pkg::*;
  import lnc_probe_pkg::*;

  logic [3:0][NUM_RVC-1:0] vc_switch_held;
  logic [3:0][NUM_RVC-1:0] vc_pending;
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
  for (genvar m = 0; m < 4; m++) begin : g_port
    for (genvar i = 0; i < NUM_RVC; i++) begin : g_vc
      localparam int unsigned E = (m + 1) * NRV + i;
      // Only the owner, launch, source and flags of an entry are read.
      /* verilator lint_off UNUSEDSIGNAL */
      ovc_t entry;
      /* verilator lint_on UNUSEDSIGNAL */
      logic credit;
      assign entry = rec_class ? table_out[E+NUM_RVC] : table_out[E];
      assign credit = rec_class ? credit_full[E+NUM_RVC] : credit_full[E];
      assign vc_ready[m][i] = !entry.valid && credit;
      assign vc_held[m][i] = entry.valid;
      assign vc_same_packet[m][i] = entry.valid && entry.owner == view.owner;
      // Count only an uncompleted hop of the same launch as a loop
      assign vc_same_launch[m][i] = vc_same_packet[m][i] && entry.launch_seq == view.launch_seq
          && !entry.cpl;
      assign vc_switch_held[m][i] = entry.valid && entry.src >= REC_W'(NREC_IN);
      assign vc_pending[m][i] = !entry.valid && !credit;
      assign vc_claimant[m][i] = entry.valid && entry.owner == claim[m+1][rec_class].owner;
    end
    assign port_local_busy[m] = dead[m] || ((vc_switch_held[m] | vc_pending[m]) == '1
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
    // Only the owner and valid bit of an entry are read.
    /* verilator lint_off UNUSEDSIGNAL */
    ovc_t entry;
    /* verilator lint_on UNUSEDSIGNAL */
    logic credit;
    assign entry = rec_class ? table_out[i+NUM_RVC] : table_out[i];
    assign credit = rec_class ? credit_full[i+NUM_RVC] : credit_full[i];
    assign local_ready[i] = !entry.valid && credit;
    assign local_foreign[i] = entry.valid && entry.owner != view.owner;
    assign local_claimant[i] = entry.valid && entry.owner == claim[PORT_LOCAL][rec_class].owner;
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
