// Circuit setup and teardown

// The unit sees buffer depths only through credit_full, so the depth parameters
// are kept for the router's common parameter set.
/* verilator lint_off UNUSEDPARAM */
module lnc_probe #(
    parameter int unsigned NUM_VC = lnc_pkg::NUM_VC_DEFAULT,
    parameter int unsigned NUM_RVC = lnc_pkg::NUM_RVC_DEFAULT,
    parameter int unsigned VC_DEPTH = lnc_pkg::VC_DEPTH_DEFAULT,
    parameter int unsigned RVC_DEPTH = lnc_pkg::RVC_DEPTH_DEFAULT,
    localparam int unsigned NVC = lnc_pkg::NUM_CLASSES * (NUM_VC + NUM_RVC)
) (
    input logic clk,
    input logic rst_n,
    input lnc_pkg::coord_t tile,
    // The unit reads only the probe fields of the configuration.
    /* verilator lint_off UNUSEDSIGNAL */
    input lnc_pkg::mesh_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    lnc_fault_if.sink faults,
    lnc_circ_if.rx rx_circ[lnc_pkg::NUM_MESH_PORTS],
    lnc_circ_if.tx tx_circ[lnc_pkg::NUM_MESH_PORTS],
    lnc_probe_in_if.probe pin[lnc_pkg::NUM_PORTS],
    lnc_probe_out_if.probe pout[lnc_pkg::NUM_PORTS],
    lnc_ivc_if.mon ivc[lnc_pkg::NUM_PORTS],
    lnc_ovc_if.mon ovc[lnc_pkg::NUM_PORTS],
    output lnc_pkg::probe_events_t events
);
  /* verilator lint_on UNUSEDPARAM */
  import lnc_pkg::*;
  import lnc_probe_pkg::*;

  // Table sizes
  localparam int unsigned NRV = NUM_CLASSES * NUM_RVC;
  localparam int unsigned NREC_IN = NUM_MESH_PORTS * NRV;
  localparam int unsigned NCTX = NUM_CLASSES * NUM_VC;
  localparam int unsigned NSW = NUM_PORTS * NCTX;
  localparam int unsigned NREC = NREC_IN + NSW;
  localparam int unsigned NOVC = NUM_PORTS * NRV;
  localparam int unsigned NREQ = NREC + NOVC;
  localparam int unsigned REQ_W = $clog2(NREQ);
  localparam int unsigned TXQ_DEPTH = 4;
  localparam int unsigned TXQ_COUNT_W = $clog2(TXQ_DEPTH + 1);
  localparam int unsigned DRAIN_W = $clog2(DRAIN_CYCLES + 1);
  localparam int unsigned ABORT_W = $clog2(ABORT_DELAY + 1);

  // ---------------------------------------------------------------- tables

  rec_t [NREC-1:0] rec;
  ovc_t [NOVC-1:0] out;
  claim_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] claim;

  // Datapath progress seen by the monitors
  logic [NREC_IN-1:0] got;
  logic [NREC_IN-1:0] tail_out;
  logic [NREC_IN-1:0][DRAIN_W-1:0] drain_timer;
  logic [NOVC-1:0] flit_sent;
  logic [NOVC-1:0] tail_sent;
  logic [NOVC-1:0][ABORT_W-1:0] abort_timer;

  // Messages waiting for the pipeline, and those arriving in this cycle
  logic [NREC_IN-1:0] probe_arrive;
  logic [NREC_IN-1:0] abort_arrive;
  logic [NOVC-1:0] ack_arrive;
  logic [NOVC-1:0] term_arrive;
  logic [NREC_IN-1:0] arrival_valid;
  head_t [NREC_IN-1:0] arrival_head;
  logic [NREC_IN-1:0] abort_flag;
  logic [NOVC-1:0][ACK_COUNT_W-1:0] ack_count;
  logic [NOVC-1:0][2:0] ack_next_d;
  logic [NOVC-1:0] term_valid;
  circ_msg_t [NOVC-1:0] term_msg;

  // Fixed facts of every record and output VC
  logic [NREC-1:0][2:0] rec_port;
  logic [NREC-1:0] rec_class;
  logic [NREC-1:0][VC_W-1:0] rec_vc;
  logic [NOVC-1:0][2:0] out_port;
  logic [NOVC-1:0][VC_W-1:0] out_vc;
  logic [NOVC-1:0] out_credit_full;

  // Switch contexts, one per normal VC of every port
  head_t [NUM_PORTS-1:0][NCTX-1:0] context_head;
  logic [NUM_PORTS-1:0][NCTX-1:0][LAUNCH_SEQ_W-1:0] context_seq;
  logic [NUM_PORTS-1:0][NCTX-1:0] context_hold;
  head_t [NSW-1:0] switch_head;
  logic [NSW-1:0][LAUNCH_SEQ_W-1:0] switch_seq;
  logic [NSW-1:0] switch_hold;
  logic [NUM_PORTS-1:0][NCTX-1:0] launch_request;
  logic [NUM_PORTS-1:0][NCTX-1:0] action_valid;
  logic [NUM_PORTS-1:0][NCTX-1:0] context_dropped;
  logic [NUM_PORTS-1:0][NCTX-1:0] context_noticed;
  localparam int DROPS_W = $clog2(NUM_PORTS * NCTX + 1);
  localparam int DROPS_MAX = (1 << EVENT_COUNT_W) - 1;
  logic [NUM_PORTS-1:0] noticed_q;
  logic [NUM_PORTS-1:0][NCTX-1:0] dropped_q;
  logic [EVENT_COUNT_W-1:0] notice_count;
  logic [DROPS_W-1:0] drops;
  logic [EVENT_COUNT_W-1:0] drop_count;
  action_e action_q;
  port_e action_port_q;
  logic [VC_W-1:0] action_vc_q;
  logic [NSW-1:0] action_hot_q;
  logic ovc_freed_q;

  // Fault state
  logic [3:0] dead;
  logic [3:0] own_dead;

  // Backoff and claim timing
  logic [BACKOFF_W-1:0] backoff_seed;

  // Keep every record index within the record pointer
  if (NREC > (1 << REC_W)) begin : g_record_width
    $error("lnc_probe: %0d records do not fit REC_W", NREC);
  end

  // Keep every switch context index within the probe's field
  if (NSW > (1 << SWITCH_CONTEXT_W)) begin : g_context_width
    $error("lnc_probe: %0d switch contexts do not fit SWITCH_CONTEXT_W", NSW);
  end

  assign own_dead = faults.map.own_dead;
  assign dead = faults.map.own_dead | faults.map.neighbor_router_dead;

  for (genvar r = 0; r < NREC; r++) begin : g_rec_facts
    if (r < NREC_IN) begin : g_input
      localparam int unsigned M = r / NRV;
      localparam int unsigned RV = r % NRV;
      assign rec_port[r] = 3'(M + 1);
      assign rec_class[r] = 1'(RV / NUM_RVC);
      assign rec_vc[r] = recovery_vc(1'(RV / NUM_RVC), RV % NUM_RVC, NUM_VC, NUM_RVC);
    end else begin : g_context
      localparam int unsigned P = (r - NREC_IN) / NCTX;
      localparam int unsigned K = (r - NREC_IN) % NCTX;
      assign rec_port[r] = 3'(P);

      // A notice circuit of a class 0 context is a class 1 circuit
      assign rec_class[r] = 1'(K / NUM_VC) || context_head[P][K].ptype == PKT_NOTICE;
      assign rec_vc[r] = normal_vc(1'(K / NUM_VC), K % NUM_VC, NUM_VC, NUM_RVC);
    end
  end

  for (genvar e = 0; e < NOVC; e++) begin : g_out_facts
    localparam int unsigned Q = e / NRV;
    localparam int unsigned RV = e % NRV;
    assign out_port[e] = 3'(Q);
    assign out_vc[e]   = recovery_vc(1'(RV / NUM_RVC), RV % NUM_RVC, NUM_VC, NUM_RVC);
    localparam logic [VC_W-1:0] VC = recovery_vc(1'(RV / NUM_RVC), RV % NUM_RVC, NUM_VC, NUM_RVC);
    assign out_credit_full[e] = pout[Q].credit_full[VC];
  end


  // Datapath state of every port, flattened
  logic [NUM_PORTS-1:0][NVC-1:0] front_valid;
  flit_kind_e [NUM_PORTS-1:0][NVC-1:0] front_kind;
  logic [NUM_PORTS-1:0] read_valid;
  logic [NUM_PORTS-1:0][VC_W-1:0] read_vc;
  logic [NUM_PORTS-1:0] st_valid;
  logic [NUM_PORTS-1:0][VC_W-1:0] st_vc;
  logic [NUM_PORTS-1:0] st_tail;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_flat
    assign front_valid[p] = ivc[p].front_valid;
    assign front_kind[p] = ivc[p].front_kind;
    assign read_valid[p] = ivc[p].read_valid;
    assign read_vc[p] = ivc[p].read_vc;
    assign st_valid[p] = ovc[p].st_valid;
    assign st_vc[p] = ovc[p].st_vc;
    assign st_tail[p] = ovc[p].st_tail;
  end

  // ---------------------------------------------------------------- arrivals

  // Every message is flagged in the cycle it arrives.
  logic [3:0] rx_valid;
  circ_msg_t [3:0] rx_msg;
  logic [3:0] probe_valid;
  logic [3:0][VC_W-1:0] probe_vc;
  head_t [3:0] probe_head;

  for (genvar m = 0; m < NUM_MESH_PORTS; m++) begin : g_rx
    assign rx_valid[m] = rx_circ[m].msg.op != CIRC_NONE && rx_circ[m].msg.op != CIRC_FSTATE;
    assign rx_msg[m] = rx_circ[m].msg;
    assign rx_circ[m].ready = 1'b1;
    assign probe_valid[m] = pin[m+1].arrive_valid;
    assign probe_vc[m] = pin[m+1].arrive_vc;
    assign probe_head[m] = pin[m+1].arrive_head;
  end

  // ---------------------------------------------------------------- event requests

  logic [NREQ-1:0] request;
  event_e [NREQ-1:0] request_kind;
  logic [NREQ-1:0] in_flight;
  logic [NREQ-1:0] pick;
  logic stall;
  logic fire;

  // Input records that hold a probe arrival
  logic [NREC_IN-1:0] arrival_waiting;
  logic [NREC_IN-1:0] rec_front;
  logic [NREC_IN-1:0] drained;

  for (genvar r = 0; r < NREC_IN; r++) begin : g_rec_request
    localparam int unsigned M = r / NRV;
    localparam int unsigned RV = r % NRV;
    localparam logic [VC_W-1:0] VC = recovery_vc(1'(RV / NUM_RVC), RV % NUM_RVC, NUM_VC, NUM_RVC);
    assign rec_front[r] = front_valid[M+1][VC];
    assign drained[r] = rec[r].drain && drain_timer[r] == '0 && !rec_front[r];
    assign arrival_waiting[r] = arrival_valid[r] || probe_arrive[r];

    // A drained record with a probe waiting takes the probe in the same step.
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
      end else if (arrival_waiting[r] && !rec[r].valid && (!rec[r].drain || drained[r])) begin
        request_kind[r] = EV_PROBE;
      end
    end
  end

  for (genvar s = 0; s < NSW; s++) begin : g_switch_request
    assign request_kind[NREC_IN+s] = launch_request[s/NCTX][s%NCTX] ? EV_LAUNCH : EV_NONE;
  end

  for (genvar e = 0; e < NOVC; e++) begin : g_out_request
    localparam int unsigned Q = e / NRV;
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
      end else if (out[e].valid && !out[e].abort_due && out[e].cpl && tail_sent[e]
                   && out_credit_full[e]) begin
        request_kind[NREC+e] = EV_OVC_RELEASE;
      end
    end
  end

  for (genvar i = 0; i < NREQ; i++) begin : g_request
    assign request[i] = request_kind[i] != EV_NONE && !in_flight[i];
  end

  // ---------------------------------------------------------------- stage 1: pick

  logic s1_valid;
  logic [REQ_W-1:0] s1_id;
  event_e s1_kind;
  logic [REQ_W-1:0] pick_id;
  event_e pick_kind;
  logic [NREC_IN-1:0] arrival_request;
  logic [NREQ-1:0] other_request;
  logic [NREC_IN-1:0] arrival_pick;
  logic [NREQ-1:0] other_pick;
  logic take_arrival;
  logic [ARRIVAL_RUN_W-1:0] arrival_run;

  // Split the requests into records with an arrival and all others
  always_comb begin
    other_request = request;
    for (int r = 0; r < NREC_IN; r++) begin
      arrival_request[r] = request[r] && arrival_waiting[r];
      other_request[r]   = request[r] && !arrival_waiting[r];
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
  ) u_arb (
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

  always_comb begin
    pick_id   = '0;
    pick_kind = EV_NONE;
    for (int i = 0; i < NREQ; i++) begin
      if (pick[i]) begin
        pick_id   = REQ_W'(i);
        pick_kind = request_kind[i];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_id <= '0;
      s1_kind <= EV_NONE;
    end else if (!stall) begin
      s1_valid <= request != '0;
      s1_id <= pick_id;
      s1_kind <= pick_kind;
    end
  end

  // ---------------------------------------------------------------- stage 2: locate

  logic s2_valid;
  logic [REQ_W-1:0] s2_id;
  event_e s2_kind;
  logic [REC_W-1:0] s2_rec;
  logic [OVC_W-1:0] s2_out;
  logic s2_cached;
  logic [1:0] s2_cached_index;
  logic s2_cached_cut;
  logic [REC_W-1:0] s1_rec;
  logic [OVC_W-1:0] s1_out;
  coord_t s1_dst;
  logic cache_hit;
  logic [1:0] cache_index;
  logic cache_cut;
  logic cache_fill;
  coord_t cache_fill_dst;
  logic [1:0] cache_fill_index;
  logic cache_fill_cut;

  // Find the record of the event and its destination
  always_comb begin
    s1_rec = '0;
    s1_out = '0;
    s1_dst = '0;
    if (s1_id < REQ_W'(NREC_IN)) begin
      s1_rec = REC_W'(s1_id);
      for (int r = 0; r < NREC_IN; r++) begin
        if (s1_id == REQ_W'(r)) s1_dst = arrival_head[r].dst;
      end
    end else if (s1_id < REQ_W'(NREC)) begin
      s1_rec = REC_W'(s1_id);
      for (int s = 0; s < NSW; s++) begin
        if (s1_id == REQ_W'(NREC_IN + s)) s1_dst = switch_head[s].dst;
      end
    end else begin
      s1_out = OVC_W'(s1_id - REQ_W'(NREC));
      for (int e = 0; e < NOVC; e++) begin
        if (s1_id == REQ_W'(NREC + e)) begin
          s1_rec = out[e].src;
          s1_dst = out[e].owner.dst;
        end
      end
    end
  end

  lnc_route_cache u_cache (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (faults.changed),
      .lookup_dst  (s1_dst),
      .lookup_hit  (cache_hit),
      .lookup_index(cache_index),
      .lookup_cut  (cache_cut),
      .fill_valid  (cache_fill),
      .fill_dst    (cache_fill_dst),
      .fill_index  (cache_fill_index),
      .fill_cut    (cache_fill_cut)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
      s2_id <= '0;
      s2_kind <= EV_NONE;
      s2_rec <= '0;
      s2_out <= '0;
      s2_cached <= 1'b0;
      s2_cached_index <= '0;
      s2_cached_cut <= 1'b0;
    end else if (!stall) begin
      s2_valid <= s1_valid;
      s2_id <= s1_id;
      s2_kind <= s1_kind;
      s2_rec <= s1_rec;
      s2_out <= s1_out;
      s2_cached <= cache_hit;
      s2_cached_index <= cache_index;
      s2_cached_cut <= cache_cut;
    end
  end

  // ---------------------------------------------------------------- stage 3: read

  decision_t decision;
  rec_t read_rec;
  logic [2:0] read_rec_port;
  logic read_rec_class;
  logic [VC_W-1:0] read_rec_vc;
  head_t read_arrival;
  head_t read_context_head;
  logic [LAUNCH_SEQ_W-1:0] read_context_seq;
  logic read_context_hold;
  logic [2:0] read_out_port;
  logic [VC_W-1:0] read_out_vc;
  logic [2:0] read_ack_d;
  circ_msg_t read_term;

  lnc_probe_read #(
      .NUM_VC (NUM_VC),
      .NUM_RVC(NUM_RVC)
  ) u_read (
      .rec_index     (s2_rec),
      .out_index     (s2_out),
      .rec           (rec),
      .rec_port      (rec_port),
      .rec_class     (rec_class),
      .rec_vc        (rec_vc),
      .arrival_head  (arrival_head),
      .switch_head   (switch_head),
      .switch_seq    (switch_seq),
      .switch_hold   (switch_hold),
      .out_port      (out_port),
      .out_vc        (out_vc),
      .ack_next_d    (ack_next_d),
      .term_msg      (term_msg),
      .rec_read      (read_rec),
      .rec_port_read (read_rec_port),
      .rec_class_read(read_rec_class),
      .rec_vc_read   (read_rec_vc),
      .arrival_read  (read_arrival),
      .context_head  (read_context_head),
      .context_seq   (read_context_seq),
      .context_hold  (read_context_hold),
      .out_port_read (read_out_port),
      .out_vc_read   (read_out_vc),
      .ack_d_read    (read_ack_d),
      .term_read     (read_term)
  );

  // Register the entries of the step
  // The step in stage 4 writes its record at the end of this cycle, so a read
  // of the same record takes the written value instead (rule 20).
  logic s3_valid;
  logic [REQ_W-1:0] s3_id;
  event_e s3_kind;
  logic [REC_W-1:0] s3_rec;
  logic [OVC_W-1:0] s3_out;
  logic s3_cached;
  logic [1:0] s3_cached_index;
  logic s3_cached_cut;
  rec_t s3_rec_read;
  logic [2:0] s3_rec_port;
  logic s3_rec_class;
  logic [VC_W-1:0] s3_rec_vc;
  head_t s3_arrival;
  head_t s3_context_head;
  logic [LAUNCH_SEQ_W-1:0] s3_context_seq;
  logic s3_context_hold;
  logic [2:0] s3_out_port;
  logic [VC_W-1:0] s3_out_vc;
  logic [2:0] s3_ack_d;
  circ_msg_t s3_term;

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
      s3_rec_read <= (fire && decision.rec_we && s3_rec == s2_rec) ? decision.rec_data : read_rec;
      s3_rec_port <= read_rec_port;
      s3_rec_class <= read_rec_class;
      s3_rec_vc <= read_rec_vc;
      s3_arrival <= read_arrival;
      s3_context_head <= read_context_head;
      s3_context_seq <= read_context_seq;
      s3_context_hold <= read_context_hold;
      s3_out_port <= read_out_port;
      s3_out_vc <= read_out_vc;
      s3_ack_d <= read_ack_d;
      s3_term <= read_term;
    end
  end

  // Mask an entry until its step has landed
  // A switch context sees the outcome of its step one cycle after the step, so
  // the entry of the step just taken stays masked for one more cycle.
  logic s4_valid;
  logic [REQ_W-1:0] s4_id;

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

  // ---------------------------------------------------------------- stage 4: decide

  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  protocol_error_t protocol_error;
  /* verilator lint_on UNUSEDSIGNAL */
  logic s3_switch;
  logic [NUM_MESH_PORTS-1:0][TXQ_COUNT_W-1:0] txq_count;
  logic [NUM_MESH_PORTS-1:0] txq_room;

  assign s3_switch = s3_rec >= REC_W'(NREC_IN);

  // Read the datapath monitors of the step as they are now
  localparam int unsigned NREC_PAD = 1 << REC_W;
  localparam int unsigned NOVC_PAD = 1 << OVC_W;
  logic [NREC_PAD-1:0] got_pad;
  logic [NREC_PAD-1:0] tail_out_pad;
  logic [NOVC_PAD-1:0] flit_sent_pad;
  logic s3_got;
  logic s3_tail_out;
  logic s3_flit_sent;

  always_comb begin
    got_pad = '0;
    tail_out_pad = '0;
    flit_sent_pad = '0;
    got_pad[NREC_IN-1:0] = got;
    tail_out_pad[NREC_IN-1:0] = tail_out;
    flit_sent_pad[NOVC-1:0] = flit_sent;
  end

  assign s3_got = got_pad[s3_rec];
  assign s3_tail_out = tail_out_pad[s3_rec];
  assign s3_flit_sent = flit_sent_pad[s3_out];

  lnc_probe_decide #(
      .NUM_VC (NUM_VC),
      .NUM_RVC(NUM_RVC)
  ) u_decide (
      .tile                (tile),
      .probe_ttl           (cfg.probe_ttl),
      .detour_limit        (cfg.detour_limit),
      .k_distance          (cfg.k_distance),
      .dead                (dead),
      .own_dead            (own_dead),
      .neighbor_router_dead(faults.map.neighbor_router_dead),
      .neighbor_dead       (faults.map.neighbor_dead),
      .kind                (s3_kind),
      .is_switch           (s3_switch),
      .rec_index           (s3_rec),
      .rec_read            (s3_rec_read),
      .rec_port            (s3_rec_port),
      .rec_class           (s3_rec_class),
      .rec_vc              (s3_rec_vc),
      .rec_got             (s3_got),
      .rec_tail_out        (s3_tail_out),
      .arrival             (probe_head_t'(s3_arrival)),
      .context_head        (s3_context_head),
      .context_seq         (s3_context_seq),
      .context_hold        (s3_context_hold),
      .out_index           (s3_out),
      .out_port            (s3_out_port),
      .out_vc              (s3_out_vc),
      .out_flit_sent       (s3_flit_sent),
      .ack_d               (s3_ack_d),
      .term                (s3_term),
      .cached              (s3_cached),
      .cached_index        (s3_cached_index),
      .cached_cut          (s3_cached_cut),
      .table_out           (out),
      .table_port          (out_port),
      .table_vc            (out_vc),
      .credit_full         (out_credit_full),
      .tail_sent           (tail_sent),
      .claim               (claim),
      .decision            (decision),
      .error               (protocol_error)
  );

  // Stall while a message queue could not take this step's messages
  always_comb begin
    for (int m = 0; m < NUM_MESH_PORTS; m++) begin
      txq_room[m] = txq_count[m] <= TXQ_COUNT_W'(TXQ_DEPTH - 2);
    end
  end

  assign stall = s3_valid && (txq_room != '1);
  assign fire  = s3_valid && !stall;

  // ---------------------------------------------------------------- table writes

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec <= '0;
    end else if (fire && decision.rec_we) begin
      rec[s3_rec] <= decision.rec_data;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out <= '0;
    end else if (fire) begin
      if (decision.mod_we) out[decision.mod_index] <= decision.mod_data;
      if (decision.alloc_we) out[decision.alloc_index] <= decision.alloc_data;
    end
  end

  // ---------------------------------------------------------------- message flags

  lnc_probe_flags #(
      .NUM_VC (NUM_VC),
      .NUM_RVC(NUM_RVC)
  ) u_flags (
      .clk             (clk),
      .rst_n           (rst_n),
      .rx_valid        (rx_valid),
      .rx_msg          (rx_msg),
      .probe_valid     (probe_valid),
      .probe_vc        (probe_vc),
      .probe_head      (probe_head),
      .fire            (fire),
      .step_rec        (s3_rec),
      .step_out        (s3_out),
      .clear_arrival   (decision.clear_arrival),
      .clear_abort     (decision.clear_abort),
      .consume_ack_step(decision.consume_ack),
      .clear_term      (decision.clear_term),
      .probe_arrive    (probe_arrive),
      .abort_arrive    (abort_arrive),
      .arrival_valid   (arrival_valid),
      .arrival_head    (arrival_head),
      .abort_flag      (abort_flag),
      .ack_arrive      (ack_arrive),
      .term_arrive     (term_arrive),
      .ack_count       (ack_count),
      .ack_next_d      (ack_next_d),
      .term_valid      (term_valid),
      .term_msg        (term_msg)
  );

  // ---------------------------------------------------------------- datapath monitors

  logic [NREC_IN-1:0] rec_valid;
  logic [NREC_IN-1:0] rec_drain;
  logic [NOVC-1:0] out_valid;
  logic [NOVC-1:0] out_abort_due;

  for (genvar r = 0; r < NREC_IN; r++) begin : g_rec_state
    assign rec_valid[r] = rec[r].valid;
    assign rec_drain[r] = rec[r].drain;
  end

  for (genvar e = 0; e < NOVC; e++) begin : g_out_state
    assign out_valid[e] = out[e].valid;
    assign out_abort_due[e] = out[e].abort_due;
  end

  lnc_probe_track #(
      .NUM_VC (NUM_VC),
      .NUM_RVC(NUM_RVC)
  ) u_track (
      .clk          (clk),
      .rst_n        (rst_n),
      .fire         (fire),
      .step_rec     (s3_rec),
      .decision     (decision),
      .rec_valid    (rec_valid),
      .rec_drain    (rec_drain),
      .out_valid    (out_valid),
      .out_abort_due(out_abort_due),
      .front_valid  (front_valid),
      .front_kind   (front_kind),
      .read_valid   (read_valid),
      .read_vc      (read_vc),
      .st_valid     (st_valid),
      .st_vc        (st_vc),
      .st_tail      (st_tail),
      .got          (got),
      .tail_out     (tail_out),
      .flit_sent    (flit_sent),
      .tail_sent    (tail_sent),
      .drain_timer  (drain_timer),
      .abort_timer  (abort_timer)
  );

  // ---------------------------------------------------------------- claims and backoff

  lnc_probe_claim u_claim (
      .clk          (clk),
      .rst_n        (rst_n),
      .probe_ttl    (cfg.probe_ttl),
      .backoff_limit(cfg.backoff_limit),
      .fire         (fire),
      .claim_set    (decision.claim_set),
      .claim_clear  (decision.claim_clear),
      .claim_class  (decision.claim_class),
      .claim_data   (decision.claim_data),
      .claim        (claim),
      .claim_timer  (),
      .backoff_seed (backoff_seed)
  );

  // ---------------------------------------------------------------- switch contexts

  // Wake the waiting contexts when an output VC is freed
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ovc_freed_q <= 1'b0;
    end else begin
      ovc_freed_q <= fire && decision.mod_we && !decision.mod_data.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      action_hot_q <= '0;
      action_q <= ACT_SENT;
      action_port_q <= PORT_LOCAL;
      action_vc_q <= '0;
    end else begin
      action_hot_q <= '0;
      if (fire && decision.act && s3_switch) begin
        for (int c = 0; c < NSW; c++) begin
          if (s3_rec == REC_W'(NREC_IN + c)) action_hot_q[c] <= 1'b1;
        end
        action_q <= decision.act_kind;
        action_port_q <= decision.act_port;
        action_vc_q <= decision.act_vc;
      end
    end
  end

  logic [NUM_PORTS-1:0][NVC-1:0] switch_bind_load;
  port_e [NUM_PORTS-1:0][NVC-1:0] switch_bind_port;
  logic [NUM_PORTS-1:0][NVC-1:0][VC_W-1:0] switch_bind_vc;
  logic [NUM_PORTS-1:0][NVC-1:0] record_bind_load;
  port_e [NUM_PORTS-1:0][NVC-1:0] record_bind_port;
  logic [NUM_PORTS-1:0][NVC-1:0][VC_W-1:0] record_bind_vc;
  logic [NUM_PORTS-1:0][NVC-1:0] discard_q;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_switch
    for (genvar k = 0; k < NCTX; k++) begin : g_context
      assign action_valid[p][k] = action_hot_q[p*NCTX+k];
      assign switch_head[p*NCTX+k] = context_head[p][k];
      assign switch_seq[p*NCTX+k] = context_seq[p][k];
      assign switch_hold[p*NCTX+k] = context_hold[p][k];
    end

    lnc_probe_switch #(
        .NUM_VC (NUM_VC),
        .NUM_RVC(NUM_RVC)
    ) u_switch (
        .clk            (clk),
        .rst_n          (rst_n),
        .tile           (tile),
        .fault_map      (faults.map),
        .backoff_seed   (backoff_seed),
        .wake           (ovc_freed_q),
        .switch_front   (pin[p].switch_front),
        .peek_valid     (pin[p].peek_valid),
        .peek_vc        (pin[p].peek_vc),
        .peek_grant     (pin[p].peek_grant),
        .peek_head_valid(pin[p].peek_head_valid),
        .peek_poison    (pin[p].peek_poison),
        .peek_head      (pin[p].peek_head),
        .bind_load      (switch_bind_load[p]),
        .bind_port      (switch_bind_port[p]),
        .bind_vc        (switch_bind_vc[p]),
        .hold           (pin[p].hold),
        .release_held   (pin[p].release_held),
        .rewind         (pin[p].rewind),
        .sink_packet    (pin[p].sink_packet),
        .held_none      (pin[p].held_none),
        .notice_valid   (pin[p].notice_valid),
        .notice_vc      (pin[p].notice_vc),
        .notice_port    (pin[p].notice_port),
        .notice_head    (pin[p].notice_head),
        .notice_sent    (pin[p].notice_sent),
        .launch_request (launch_request[p]),
        .context_head   (context_head[p]),
        .context_seq    (context_seq[p]),
        .context_hold   (context_hold[p]),
        .action_valid   (action_valid[p]),
        .action         (action_q),
        .action_port    (action_port_q),
        .action_vc      (action_vc_q),
        .dropped        (context_dropped[p]),
        .noticed        (context_noticed[p])
    );

    // Merge the binds of switching heads and of circuit records
    for (genvar v = 0; v < NVC; v++) begin : g_vc
      assign pin[p].bind_load[v] = switch_bind_load[p][v] || record_bind_load[p][v];
      assign pin[p].bind_port[v] = record_bind_load[p][v] ? record_bind_port[p][v]
                                                          : switch_bind_port[p][v];
      assign pin[p].bind_vc[v] = record_bind_load[p][v] ? record_bind_vc[p][v]
                                                        : switch_bind_vc[p][v];
    end
    assign pin[p].discard = discard_q[p];
  end

  // Register the binds and discards of circuit records
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_bind_load <= '0;
      record_bind_port <= '0;
      record_bind_vc   <= '0;
    end else begin
      record_bind_load <= '0;
      if (fire && decision.bind_valid && !s3_switch) begin
        record_bind_load[decision.bind_in_port][decision.bind_in_vc] <= 1'b1;
        record_bind_port[decision.bind_in_port][decision.bind_in_vc] <= decision.bind_out_port;
        record_bind_vc[decision.bind_in_port][decision.bind_in_vc]   <= decision.bind_out_vc;
      end
    end
  end

  logic [NUM_PORTS-1:0][NVC-1:0] discard_next;

  // End the discard once the drain is done
  // A probe step can end the drain and, at the destination, bind the VC at once.
  // The allocator registers the discard, so it must fall before that step.
  always_comb begin
    discard_next = '0;
    for (int r = 0; r < NREC_IN; r++) begin
      discard_next[r/NRV+1][recovery_vc(1'((r%NRV)/NUM_RVC), (r%NRV)%NUM_RVC, NUM_VC, NUM_RVC)] |=
          rec[r].killed || (rec[r].drain && !drained[r]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      discard_q <= '0;
    end else begin
      discard_q <= discard_next;
    end
  end

  // ---------------------------------------------------------------- outgoing messages

  logic [NUM_MESH_PORTS-1:0] tx_ready;
  circ_msg_t [NUM_MESH_PORTS-1:0] tx_msg;
  logic [NUM_MESH_PORTS-1:0] send_ready;
  logic [NUM_MESH_PORTS-1:0] send_valid;
  logic [NUM_MESH_PORTS-1:0][VC_W-1:0] send_vc;
  head_t [NUM_MESH_PORTS-1:0] send_head;

  lnc_probe_tx #(
      .NUM_RVC  (NUM_RVC),
      .TXQ_DEPTH(TXQ_DEPTH)
  ) u_tx (
      .clk         (clk),
      .rst_n       (rst_n),
      .fire        (fire),
      .decision    (decision),
      .own_dead    (own_dead),
      .tx_ready    (tx_ready),
      .tx_msg      (tx_msg),
      .txq_count   (txq_count),
      .send_ready  (send_ready),
      .send_valid  (send_valid),
      .send_vc     (send_vc),
      .send_head   (send_head),
      .probeq_count()
  );

  for (genvar m = 0; m < NUM_MESH_PORTS; m++) begin : g_tx
    assign tx_ready[m] = tx_circ[m].ready;
    assign tx_circ[m].msg = tx_msg[m];
    assign send_ready[m] = pout[m+1].send_ready;
    assign pout[m+1].send_valid = send_valid[m];
    assign pout[m+1].send_vc = send_vc[m];
    assign pout[m+1].send_head = send_head[m];
  end

  assign pout[PORT_LOCAL].send_valid = 1'b0;
  assign pout[PORT_LOCAL].send_vc = '0;
  assign pout[PORT_LOCAL].send_head = '0;

  // ---------------------------------------------------------------- events

  // Register the notice and drop pulses of every context
  // The notice pulse follows the allocator's late grant, so the counts are
  // taken a cycle later from registers.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      noticed_q <= '0;
      dropped_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        noticed_q[p] <= context_noticed[p] != '0;
      end
      dropped_q <= context_dropped;
    end
  end

  // Count notices and drops of every context
  // A port sends at most one notice a cycle. Drops saturate at the count's
  // largest value, which needs more dropping contexts in one cycle than a
  // link death can end.
  always_comb begin
    notice_count = '0;
    drops = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      notice_count += EVENT_COUNT_W'(noticed_q[p]);
      for (int k = 0; k < NCTX; k++) begin
        drops += DROPS_W'(dropped_q[p][k]);
      end
    end
    drop_count = (drops > DROPS_W'(DROPS_MAX)) ? '1 : EVENT_COUNT_W'(drops);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events <= '0;
      cache_fill <= 1'b0;
      cache_fill_dst <= '0;
      cache_fill_index <= '0;
      cache_fill_cut <= 1'b0;
    end else begin
      events.launched <= fire && decision.launched;
      events.nack <= fire && decision.nack;
      events.kill <= fire && decision.kill;
      events.decerr_notice <= notice_count;
      events.class1_dropped <= drop_count;
      cache_fill <= fire && decision.fill;
      cache_fill_dst <= decision.fill_dst;
      cache_fill_index <= decision.fill_index;
      cache_fill_cut <= decision.fill_cut;
    end
  end

endmodule
