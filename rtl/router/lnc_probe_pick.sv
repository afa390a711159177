// Requests and pick stage of the probe pipeline

module lnc_probe_pick #(
    parameter int unsigned NUM_VC = lnc_pkg::NUM_VC_DEFAULT,
    parameter int unsigned NUM_RVC = lnc_pkg::NUM_RVC_DEFAULT,
    parameter int unsigned NSW = lnc_pkg::NUM_PORTS * lnc_pkg::NUM_CLASSES * NUM_VC,
    localparam int unsigned NRV = lnc_pkg::NUM_CLASSES * NUM_RVC,
    localparam int unsigned NREC_IN = lnc_pkg::NUM_MESH_PORTS * NRV * lnc_probe_pkg::CIRCUIT_TAGS,
    localparam int unsigned NREC = NREC_IN + NSW,
    localparam int unsigned NOVC = lnc_pkg::NUM_PORTS * NRV * lnc_probe_pkg::CIRCUIT_TAGS,
    localparam int unsigned NREQ = NREC + NOVC,
    localparam int unsigned REQ_W = $clog2(NREQ),
    localparam int unsigned ABORT_W = $clog2(lnc_probe_pkg::ABORT_DELAY + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic stall,
    input logic fire,
    input logic [3:0] own_dead,

    // Input records and their flags
    input lnc_probe_pkg::rec_t [NREC_IN-1:0] rec,
    input logic [NREC_IN-1:0] arrival_waiting,
    input logic [NREC_IN-1:0] arrival_class,
    input logic [NREC_IN-1:0] drained,
    input logic [NREC_IN-1:0] abort_flag,
    input logic [NREC_IN-1:0] abort_arrive,
    input logic [NREC_IN-1:0] tail_out,

    // Switch contexts
    input logic [NSW-1:0] launch_request,

    // Output VC entries and their flags
    input lnc_probe_pkg::ovc_t [NOVC-1:0] out,
    input logic [NOVC-1:0][lnc_probe_pkg::ACK_COUNT_W-1:0] ack_count,
    input logic [NOVC-1:0] ack_arrive,
    input logic [NOVC-1:0] term_valid,
    input logic [NOVC-1:0] term_arrive,
    input logic [NOVC-1:0][ABORT_W-1:0] abort_timer,
    input logic [NOVC-1:0] tail_sent,

    // Steps in later stages
    input logic s2_valid,
    input logic [REQ_W-1:0] s2_id,
    input logic s3_valid,
    input logic [REQ_W-1:0] s3_id,

    // Read only by the bound checker
    output logic [NREQ-1:0] request,
    output logic [NREQ-1:0] pick,

    output logic s1_valid,
    output logic [REQ_W-1:0] s1_id,
    output lnc_probe_pkg::event_e s1_kind
);
  import lnc_pkg::*;
  import lnc_probe_pkg::*;

  localparam int unsigned KIND_W = $bits(event_e);

  event_e [NREQ-1:0] request_kind;
  logic [NREQ-1:0] in_flight;
  logic s4_valid;
  logic [REQ_W-1:0] s4_id;

  logic [NREC_IN-1:0] arrival_request;
  logic [NREQ-1:0] other_request;
  logic [NREC_IN-1:0] arrival_pick;
  logic [NREQ-1:0] other_pick;
  logic take_arrival;
  logic [ARRIVAL_RUN_W-1:0] arrival_run;
  logic [REQ_W-1:0] arrival_id;
  logic [REQ_W-1:0] other_id;
  logic [KIND_W-1:0] arrival_kind;
  logic [KIND_W-1:0] other_kind;

  // Raise the first event of every input record
  // A drained record with a probe waiting takes the probe in the same step. A
  // probe also waits while the other tag of its VC discards or drains.
  for (genvar r = 0; r < NREC_IN; r++) begin : g_rec_request
    localparam int unsigned M = r / (NRV * CIRCUIT_TAGS);
    localparam int unsigned OTHER = r ^ 1;
    logic other_clears;
    assign other_clears = (rec[OTHER].valid && rec[OTHER].killed && !tail_out[OTHER])
        || (rec[OTHER].drain && !drained[OTHER]);

    always_comb begin
      request_kind[r] = EV_NONE;
      if (abort_flag[r] || abort_arrive[r]) begin
        request_kind[r] = EV_ABORT;
      end else if (rec[r].valid && !rec[r].indead && own_dead[M]) begin
        request_kind[r] = EV_INDEAD;
      end else if (drained[r] && !arrival_waiting[r]) begin
        request_kind[r] = EV_DRAIN;
      end else if (rec[r].valid && !rec[r].killed && rec[r].cpl && tail_out[r]) begin
        request_kind[r] = EV_RELEASE;
      end else if (arrival_waiting[r] && !rec[r].valid && (!rec[r].drain || drained[r])
                   && !other_clears) begin
        request_kind[r] = EV_PROBE;
      end
    end
  end

  for (genvar c = 0; c < NSW; c++) begin : g_switch_request
    assign request_kind[NREC_IN+c] = launch_request[c] ? EV_LAUNCH : EV_NONE;
  end

  // Raise the first event of every output VC entry
  for (genvar e = 0; e < NOVC; e++) begin : g_out_request
    localparam int unsigned Q = e / (NRV * CIRCUIT_TAGS);
    logic link_dead;
    if (Q == 0) begin : g_local
      assign link_dead = 1'b0;
    end else begin : g_mesh
      assign link_dead = own_dead[Q-1];
    end

    always_comb begin
      request_kind[NREC+e] = EV_NONE;
      if (ack_count[e] != '0 || ack_arrive[e]) begin
        request_kind[NREC+e] = EV_ACK;
      end else if (term_valid[e] || term_arrive[e]) begin
        request_kind[NREC+e] = EV_TERM;
      end else if (out[e].valid && link_dead) begin
        request_kind[NREC+e] = EV_DEAD;
      end else if (out[e].valid && out[e].abort_due && abort_timer[e] == '0) begin
        request_kind[NREC+e] = EV_ABORT_SEND;
      end else if (out[e].valid && !out[e].abort_due && out[e].cpl && tail_sent[e]) begin
        request_kind[NREC+e] = EV_OVC_RELEASE;
      end
    end
  end

  // Mask an entry until its step has landed
  // A switch context sees the outcome of its step one cycle after the step, so
  // the entry of the step just taken stays masked for one more cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s4_valid <= 1'b0;
      s4_id <= '0;
    end else begin
      s4_valid <= fire;
      s4_id <= s3_id;
    end
  end

  always_comb begin
    in_flight = '0;
    if (s1_valid) in_flight[s1_id] = 1'b1;
    if (s2_valid) in_flight[s2_id] = 1'b1;
    if (s3_valid) in_flight[s3_id] = 1'b1;
    if (s4_valid) in_flight[s4_id] = 1'b1;
  end

  for (genvar i = 0; i < NREQ; i++) begin : g_request
    assign request[i] = request_kind[i] != EV_NONE && !in_flight[i];
  end

  // Split the requests into records with an arrival on their VC and all others
  always_comb begin
    other_request = request;
    for (int r = 0; r < NREC_IN; r++) begin
      arrival_request[r] = request[r] && arrival_class[r];
      other_request[r]   = request[r] && !arrival_class[r];
    end
  end

  lnc_rr_arb #(
      .N(NREC_IN)
  ) u_arrival_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (arrival_request),
      .advance(!stall && take_arrival),
      .grant  (arrival_pick)
  );

  lnc_rr_arb #(
      .N(NREQ)
  ) u_other_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (other_request),
      .advance(!stall && !take_arrival),
      .grant  (other_pick)
  );

  // Take arrivals first, but let the others in after ARRIVAL_RUN arrival steps
  assign take_arrival = arrival_request != '0
      && (other_request == '0 || arrival_run < ARRIVAL_RUN_W'(ARRIVAL_RUN));
  assign pick = take_arrival ? NREQ'(arrival_pick) : other_pick;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrival_run <= '0;
    end else if (!stall && other_request != '0) begin
      arrival_run <= take_arrival ? arrival_run + 1'b1 : '0;
    end
  end

  // Encode each arbiter's grant before the choice between them
  // A grant is one-hot, so every bit of the index and kind is an OR of the
  // grants that have it set. Synthesis builds that OR as a tree, where a loop
  // that kept the last match built a chain through every entry.
  for (genvar b = 0; b < REQ_W; b++) begin : g_index_bit
    logic [NREQ-1:0] has_bit;
    for (genvar i = 0; i < NREQ; i++) begin : g_entry
      assign has_bit[i] = 1'((i >> b) & 1);
    end
    assign arrival_id[b] = |(arrival_pick & has_bit[NREC_IN-1:0]);
    assign other_id[b]   = |(other_pick & has_bit);
  end

  for (genvar b = 0; b < KIND_W; b++) begin : g_kind_bit
    logic [NREQ-1:0] kind_bit;
    for (genvar i = 0; i < NREQ; i++) begin : g_entry
      assign kind_bit[i] = request_kind[i][b];
    end
    assign arrival_kind[b] = |(arrival_pick & kind_bit[NREC_IN-1:0]);
    assign other_kind[b]   = |(other_pick & kind_bit);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_id <= '0;
      s1_kind <= EV_NONE;
    end else if (!stall) begin
      s1_valid <= request != '0;
      s1_id <= take_arrival ? arrival_id : other_id;
      s1_kind <= event_e'(take_arrival ? arrival_kind : other_kind);
    end
  end

endmodule
