// Read stage of the probe pipeline

module lnc_probe_read #(
    parameter int unsigned NUM_VC = lnc_pkg::NUM_VC_DEFAULT,
    parameter int unsigned NUM_RVC = lnc_pkg::NUM_RVC_DEFAULT,
    parameter int unsigned NSW = lnc_pkg::NUM_PORTS * lnc_pkg::NUM_CLASSES * NUM_VC,
    localparam int unsigned NRV = lnc_pkg::NUM_CLASSES * NUM_RVC,
    localparam int unsigned NREC_IN = lnc_pkg::NUM_MESH_PORTS * NRV * lnc_probe_pkg::CIRCUIT_TAGS,
    localparam int unsigned NREC = NREC_IN + NSW,
    localparam int unsigned NOVC = lnc_pkg::NUM_PORTS * NRV * lnc_probe_pkg::CIRCUIT_TAGS,
    localparam int unsigned REQ_W = $clog2(NREC + NOVC)
) (
    input logic clk,
    input logic rst_n,
    input logic stall,
    input lnc_pkg::coord_t tile,
    input logic [lnc_pkg::TTL_W-1:0] probe_ttl,
    input logic [lnc_pkg::DETOUR_W-1:0] detour_limit,
    input logic [lnc_pkg::K_W-1:0] k_distance,

    // Step of stage 2
    input logic s2_valid,
    input logic [REQ_W-1:0] s2_id,
    input lnc_probe_pkg::event_e s2_kind,
    input logic [lnc_probe_pkg::REC_W-1:0] s2_rec,
    input logic [lnc_probe_pkg::OVC_W-1:0] s2_out,
    input logic s2_cached,
    input logic [1:0] s2_cached_index,
    input logic s2_cached_cut,

    // Record write of the step in stage 4
    input logic write_valid,
    input lnc_probe_pkg::rec_t write_data,

    // Tables
    input lnc_probe_pkg::rec_t [NREC-1:0] rec,
    input logic [NREC-1:0][2:0] rec_port,
    input logic [NREC-1:0] rec_class,
    input logic [NREC-1:0][lnc_pkg::VC_W-1:0] rec_vc,
    input lnc_pkg::head_t [NREC_IN-1:0] arrival_head,
    input lnc_pkg::head_t [NSW-1:0] switch_head,
    input logic [NSW-1:0][lnc_pkg::LAUNCH_SEQ_W-1:0] switch_seq,
    input logic [NSW-1:0] switch_hold,
    input logic [NOVC-1:0][2:0] out_port,
    input logic [NOVC-1:0][lnc_pkg::VC_W-1:0] out_vc,
    input logic [NOVC-1:0][2:0] ack_next_d,
    input lnc_pkg::circ_msg_t [NOVC-1:0] term_msg,

    // Step of stage 4
    output logic s3_valid,
    output logic [REQ_W-1:0] s3_id,
    output lnc_probe_pkg::event_e s3_kind,
    output logic [lnc_probe_pkg::REC_W-1:0] s3_rec,
    output logic [lnc_probe_pkg::OVC_W-1:0] s3_out,
    output logic s3_cached,
    output logic [1:0] s3_cached_index,
    output logic s3_cached_cut,
    output lnc_probe_pkg::rec_t s3_rec_read,
    output lnc_probe_pkg::rec_t s3_view,
    output logic s3_ack_first,
    output logic [2:0] s3_rec_port,
    output logic s3_rec_class,
    output logic [lnc_pkg::VC_W-1:0] s3_rec_vc,
    output logic [2:0] s3_out_port,
    output logic [lnc_pkg::VC_W-1:0] s3_out_vc,
    output logic [2:0] s3_ack_d,
    output lnc_pkg::circ_msg_t s3_term
);
  import lnc_pkg::*;
  import lnc_probe_pkg::*;

  // Pad every table to the full range of its pointer, so no read passes its end
  localparam int unsigned NREC_PAD = 1 << REC_W;
  localparam int unsigned NOVC_PAD = 1 << OVC_W;

  rec_t [NREC_PAD-1:0] rec_pad;
  logic [NREC_PAD-1:0][2:0] rec_port_pad;
  logic [NREC_PAD-1:0] rec_class_pad;
  logic [NREC_PAD-1:0][VC_W-1:0] rec_vc_pad;
  head_t [NREC_PAD-1:0] arrival_pad;
  head_t [NREC_PAD-1:0] switch_head_pad;
  logic [NREC_PAD-1:0][LAUNCH_SEQ_W-1:0] switch_seq_pad;
  logic [NREC_PAD-1:0] switch_hold_pad;
  logic [NOVC_PAD-1:0][2:0] out_port_pad;
  logic [NOVC_PAD-1:0][VC_W-1:0] out_vc_pad;
  logic [NOVC_PAD-1:0][2:0] ack_next_d_pad;
  circ_msg_t [NOVC_PAD-1:0] term_msg_pad;

  rec_t rec_now;
  // Only the identity and search fields of a head are read.
  /* verilator lint_off UNUSEDSIGNAL */
  probe_head_t arrival;
  head_t context_head;
  /* verilator lint_on UNUSEDSIGNAL */
  circ_msg_t term;
  rec_t view;
  logic ack_first;

  // Place switch records at their record index
  // The padded record table is cleared entry by entry, because a single fill
  // of its whole width passes the replication limit of lint.
  always_comb begin
    for (int r = 0; r < NREC_PAD; r++) begin
      rec_pad[r] = '0;
    end
    rec_port_pad = '0;
    rec_class_pad = '0;
    rec_vc_pad = '0;
    arrival_pad = '0;
    switch_head_pad = '0;
    switch_seq_pad = '0;
    switch_hold_pad = '0;
    for (int r = 0; r < NREC; r++) begin
      rec_pad[r] = rec[r];
      rec_port_pad[r] = rec_port[r];
      rec_class_pad[r] = rec_class[r];
      rec_vc_pad[r] = rec_vc[r];
    end
    for (int r = 0; r < NREC_IN; r++) begin
      arrival_pad[r] = arrival_head[r];
    end
    for (int c = 0; c < NSW; c++) begin
      switch_head_pad[NREC_IN+c] = switch_head[c];
      switch_seq_pad[NREC_IN+c]  = switch_seq[c];
      switch_hold_pad[NREC_IN+c] = switch_hold[c];
    end
  end

  always_comb begin
    out_port_pad = '0;
    out_vc_pad = '0;
    ack_next_d_pad = '0;
    term_msg_pad = '0;
    for (int e = 0; e < NOVC; e++) begin
      out_port_pad[e] = out_port[e];
      out_vc_pad[e] = out_vc[e];
      ack_next_d_pad[e] = ack_next_d[e];
      term_msg_pad[e] = term_msg[e];
    end
  end

  // Take the record that stage 4 writes at the end of this cycle (rule 20)
  assign rec_now = write_valid && s3_rec == s2_rec ? write_data : rec_pad[s2_rec];
  assign arrival = probe_head_t'(arrival_pad[s2_rec]);
  assign context_head = switch_head_pad[s2_rec];
  assign term = term_msg_pad[s2_out];

  // Prepare the record as the event will see it
  // Stage 4 starts its compares from this register instead of a choice by the
  // event kind. Only the output death of EV_DEAD is left to stage 4, because it
  // reads the output VC table as stage 4 finds it.
  always_comb begin
    logic [UNCOMMITTED_W-1:0] entered;
    view = rec_now;
    ack_first = 1'b0;
    entered = arrival.uncommitted + 1'b1;
    case (s2_kind)
      EV_PROBE: begin
        view = '0;
        view.valid = 1'b1;
        view.owner = '{arrival.mclass, arrival.switch_tile, arrival.switch_context, arrival.dst};
        view.launch_seq = arrival.launch_seq;
        view.k = arrival.k;
        view.age = arrival.age;
        view.budget = arrival.detour;
        view.ttl = arrival.ttl;
        view.busy = arrival.busy;
        view.hold = arrival.hold;
        view.u = entered;

        // Commit hop m - K once u would pass the K of the probe
        if (!arrival.hold && (arrival.uncommitted >= UNCOMMITTED_W'(arrival.k))) begin
          ack_first = 1'b1;
          view.u = UNCOMMITTED_W'(arrival.k);
        end
      end
      EV_LAUNCH: begin
        view = '0;
        view.valid = 1'b1;
        view.owner = '{
            context_head.mclass,
            tile,
            SWITCH_CONTEXT_W'(s2_rec - REC_W'(NREC_IN)),
            context_head.dst
        };
        view.launch_seq = switch_seq_pad[s2_rec];
        view.k = k_distance;
        view.age = context_head.age;
        view.budget = detour_limit;
        view.ttl = probe_ttl;
        view.hold = switch_hold_pad[s2_rec];
      end
      EV_TERM: begin
        if (term.op == CIRC_NACK) begin
          view.ttl = term.info;
          view.busy = rec_now.busy || term.cause.busy;
          view.causes.busy = rec_now.causes.busy || term.cause.busy;
          view.causes.budget = rec_now.causes.budget || term.cause.budget;
          view.causes.dead = rec_now.causes.dead || term.cause.dead;
          view.out_valid = 1'b0;
        end
      end
      default: ;
    endcase
  end

  // Register the step
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
      s3_id <= '0;
      s3_kind <= EV_NONE;
      s3_rec <= '0;
      s3_out <= '0;
      s3_cached <= 1'b0;
      s3_cached_index <= '0;
      s3_cached_cut <= 1'b0;
    end else if (!stall) begin
      s3_valid <= s2_valid;
      s3_id <= s2_id;
      s3_kind <= s2_kind;
      s3_rec <= s2_rec;
      s3_out <= s2_out;
      s3_cached <= s2_cached;
      s3_cached_index <= s2_cached_index;
      s3_cached_cut <= s2_cached_cut;
    end
  end

  always_ff @(posedge clk) begin
    if (!stall) begin
      s3_rec_read <= rec_now;
      s3_view <= view;
      s3_ack_first <= ack_first;
      s3_rec_port <= rec_port_pad[s2_rec];
      s3_rec_class <= rec_class_pad[s2_rec];
      s3_rec_vc <= rec_vc_pad[s2_rec];
      s3_out_port <= out_port_pad[s2_out];
      s3_out_vc <= out_vc_pad[s2_out];
      s3_ack_d <= ack_next_d_pad[s2_out];
      s3_term <= term;
    end
  end

endmodule
