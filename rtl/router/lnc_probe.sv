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
  localparam int unsigned NREC_IN = NUM_MESH_PORTS * NRV * CIRCUIT_TAGS;
  localparam int unsigned NCTX = NUM_CLASSES * NUM_VC;
  localparam int unsigned NSW = NUM_PORTS * NCTX;
  localparam int unsigned NREC = NREC_IN + NSW;
  localparam int unsigned NOVC = NUM_PORTS * NRV * CIRCUIT_TAGS;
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
  logic [NREC_IN-1:0] tail_out;
  logic [NREC_IN-1:0][DRAIN_W-1:0] drain_timer;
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
  action_e action_q;
  port_e action_port_q;
  logic [VC_W-1:0] action_vc_q;
  logic [NSW-1:0] action_hot_q;
  logic [NUM_PORTS*NRV-1:0] vc_open;
  logic [NUM_PORTS*NRV-1:0] vc_open_q;
  logic vc_opened_q;

  // Coordinate and fault state
  coord_t tile_q;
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

  // Register the coordinate
  // The coordinate is fixed while the router runs, and the register keeps its
  // port delay off the decision. It loads in reset too, so it is valid at the
  // first step.
  always_ff @(posedge clk) begin
    tile_q <= tile;
  end

  assign own_dead = faults.map.own_dead;
  assign dead = faults.map.own_dead | faults.map.neighbor_router_dead;

  for (genvar r = 0; r < NREC; r++) begin : g_rec_facts
    if (r < NREC_IN) begin : g_input
      localparam int unsigned M = r / (NRV * CIRCUIT_TAGS);
      localparam int unsigned RV = (r / CIRCUIT_TAGS) % NRV;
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
    localparam int unsigned Q = e / (NRV * CIRCUIT_TAGS);
    localparam int unsigned RV = (e / CIRCUIT_TAGS) % NRV;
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

  // ---------------------------------------------------------------- stage 1: requests and pick

  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NREQ-1:0] request;
  logic [NREQ-1:0] pick;
  /* verilator lint_on UNUSEDSIGNAL */
  logic stall;
  logic fire;

  // Steps held by stages 1 to 3
  logic s1_valid;
  logic [REQ_W-1:0] s1_id;
  event_e s1_kind;
  logic s2_valid;
  logic [REQ_W-1:0] s2_id;
  event_e s2_kind;
  logic [REC_W-1:0] s2_rec;
  logic [OVC_W-1:0] s2_out;
  logic s2_cached;
  logic [1:0] s2_cached_index;
  logic s2_cached_cut;
  logic s3_valid;
  logic [REQ_W-1:0] s3_id;
  event_e s3_kind;
  logic [REC_W-1:0] s3_rec;
  logic [OVC_W-1:0] s3_out;
  logic s3_cached;
  logic [1:0] s3_cached_index;
  logic s3_cached_cut;
  rec_t s3_rec_read;
  rec_t s3_view;
  logic s3_ack_first;
  logic [2:0] s3_rec_port;
  logic s3_rec_class;
  logic [VC_W-1:0] s3_rec_vc;
  logic [2:0] s3_out_port;
  logic [VC_W-1:0] s3_out_vc;
  logic [2:0] s3_ack_d;
  circ_msg_t s3_term;

  // Input records that hold a probe arrival or have drained
  logic [NREC_IN-1:0] arrival_waiting;
  logic [NREC_IN-1:0] arrival_class;
  logic [NREC_IN-1:0] rec_front;
  logic [NREC_IN-1:0] drained;

  for (genvar r = 0; r < NREC_IN; r++) begin : g_rec_waiting
    localparam int unsigned M = r / (NRV * CIRCUIT_TAGS);
    localparam int unsigned RV = (r / CIRCUIT_TAGS) % NRV;
    localparam logic [VC_W-1:0] VC = recovery_vc(1'(RV / NUM_RVC), RV % NUM_RVC, NUM_VC, NUM_RVC);
    assign rec_front[r] = front_valid[M+1][VC];
    assign drained[r] = rec[r].drain && drain_timer[r] == '0 && !rec_front[r];
    assign arrival_waiting[r] = arrival_valid[r] || probe_arrive[r];
  end

  // Serve both records of a VC first while either holds a probe arrival
  // The arrival can wait for the other tag's ABORT step, which must then
  // meet the arrival bound as well.
  for (genvar r = 0; r < NREC_IN; r++) begin : g_arrival_class
    assign arrival_class[r] = arrival_waiting[r] || arrival_waiting[r^1];
  end

  lnc_probe_pick #(
      .NUM_VC (NUM_VC),
      .NUM_RVC(NUM_RVC),
      .NSW    (NSW)
  ) u_pick (
      .clk            (clk),
      .rst_n          (rst_n),
      .stall          (stall),
      .fire           (fire),
      .own_dead       (own_dead),
      .rec            (rec[NREC_IN-1:0]),
      .arrival_waiting(arrival_waiting),
      .arrival_class  (arrival_class),
      .drained        (drained),
      .abort_flag     (abort_flag),
      .abort_arrive   (abort_arrive),
      .tail_out       (tail_out),
      .launch_request (launch_request),
      .out            (out),
      .ack_count      (ack_count),
      .ack_arrive     (ack_arrive),
      .term_valid     (term_valid),
      .term_arrive    (term_arrive),
      .abort_timer    (abort_timer),
      .tail_sent      (tail_sent),
      .s2_valid       (s2_valid),
      .s2_id          (s2_id),
      .s3_valid       (s3_valid),
      .s3_id          (s3_id),
      .request        (request),
      .pick           (pick),
      .s1_valid       (s1_valid),
      .s1_id          (s1_id),
      .s1_kind        (s1_kind)
  );

  // ---------------------------------------------------------------- stage 2: locate

  logic cache_fill;
  coord_t cache_fill_dst;
  logic [1:0] cache_fill_index;
  logic cache_fill_cut;

  lnc_probe_locate #(
      .NUM_VC (NUM_VC),
      .NUM_RVC(NUM_RVC),
      .NSW    (NSW)
  ) u_locate (
      .clk            (clk),
      .rst_n          (rst_n),
      .stall          (stall),
      .flush          (faults.changed),
      .s1_valid       (s1_valid),
      .s1_id          (s1_id),
      .s1_kind        (s1_kind),
      .arrival_head   (arrival_head),
      .switch_head    (switch_head),
      .out            (out),
      .fill_valid     (cache_fill),
      .fill_dst       (cache_fill_dst),
      .fill_index     (cache_fill_index),
      .fill_cut       (cache_fill_cut),
      .reach          (faults.reach),
      .s2_valid       (s2_valid),
      .s2_id          (s2_id),
      .s2_kind        (s2_kind),
      .s2_rec         (s2_rec),
      .s2_out         (s2_out),
      .s2_cached      (s2_cached),
      .s2_cached_index(s2_cached_index),
      .s2_cached_cut  (s2_cached_cut)
  );

  // ---------------------------------------------------------------- stage 3: read

  decision_t decision;

  lnc_probe_read #(
      .NUM_VC (NUM_VC),
      .NUM_RVC(NUM_RVC),
      .NSW    (NSW)
  ) u_read (
      .clk            (clk),
      .rst_n          (rst_n),
      .stall          (stall),
      .tile           (tile_q),
      .probe_ttl      (cfg.probe_ttl),
      .detour_limit   (cfg.detour_limit),
      .k_distance     (cfg.k_distance),
      .s2_valid       (s2_valid),
      .s2_id          (s2_id),
      .s2_kind        (s2_kind),
      .s2_rec         (s2_rec),
      .s2_out         (s2_out),
      .s2_cached      (s2_cached),
      .s2_cached_index(s2_cached_index),
      .s2_cached_cut  (s2_cached_cut),
      .write_valid    (fire && decision.rec_we),
      .write_data     (decision.rec_data),
      .rec            (rec),
      .rec_port       (rec_port),
      .rec_class      (rec_class),
      .rec_vc         (rec_vc),
      .arrival_head   (arrival_head),
      .switch_head    (switch_head),
      .switch_seq     (switch_seq),
      .switch_hold    (switch_hold),
      .out_port       (out_port),
      .out_vc         (out_vc),
      .ack_next_d     (ack_next_d),
      .term_msg       (term_msg),
      .s3_valid       (s3_valid),
      .s3_id          (s3_id),
      .s3_kind        (s3_kind),
      .s3_rec         (s3_rec),
      .s3_out         (s3_out),
      .s3_cached      (s3_cached),
      .s3_cached_index(s3_cached_index),
      .s3_cached_cut  (s3_cached_cut),
      .s3_rec_read    (s3_rec_read),
      .s3_view        (s3_view),
      .s3_ack_first   (s3_ack_first),
      .s3_rec_port    (s3_rec_port),
      .s3_rec_class   (s3_rec_class),
      .s3_rec_vc      (s3_rec_vc),
      .s3_out_port    (s3_out_port),
      .s3_out_vc      (s3_out_vc),
      .s3_ack_d       (s3_ack_d),
      .s3_term        (s3_term)
  );

  // ---------------------------------------------------------------- stage 4: decide

  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  protocol_error_t protocol_error;
  /* verilator lint_on UNUSEDSIGNAL */
  logic s3_switch;
  logic [NUM_MESH_PORTS-1:0][TXQ_COUNT_W-1:0] txq_count;
  logic [NUM_MESH_PORTS-1:0] txq_room;

  assign s3_switch = s3_rec >= REC_W'(NREC_IN);

  logic s3_got;
  logic s3_tail_out;
  logic s3_flit_sent;

  lnc_probe_decide #(
      .NUM_VC (NUM_VC),
      .NUM_RVC(NUM_RVC)
  ) u_decide (
      .tile                (tile_q),
      .dead                (dead),
      .own_dead            (own_dead),
      .neighbor_router_dead(faults.map.neighbor_router_dead),
      .neighbor_dead       (faults.map.neighbor_dead),
      .kind                (s3_kind),
      .is_switch           (s3_switch),
      .rec_index           (s3_rec),
      .rec_read            (s3_rec_read),
      .step_view           (s3_view),
      .ack_first           (s3_ack_first),
      .rec_port            (s3_rec_port),
      .rec_class           (s3_rec_class),
      .rec_vc              (s3_rec_vc),
      .rec_got             (s3_got),
      .rec_tail_out        (s3_tail_out),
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
    end else if (fire) begin
      if (decision.rec_we) rec[s3_rec] <= decision.rec_data;

      // End the drain of the other tag when a probe takes the VC
      // The other record was drained when the probe was picked, and the
      // upstream router had every credit back before it sent the probe, so
      // the flits that follow belong to the new circuit.
      for (int r = 0; r < NREC_IN; r++) begin
        if (decision.init_rec && s3_rec == REC_W'(r ^ 1)) rec[r].drain <= 1'b0;
      end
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
  logic [NREC_IN-1:0] rec_killed;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NREC_IN-1:0] record_discard;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_PORTS-1:0][NVC-1:0] record_bind_load;
  port_e [NUM_PORTS-1:0][NVC-1:0] record_bind_port;
  logic [NUM_PORTS-1:0][NVC-1:0][VC_W-1:0] record_bind_vc;
  logic [NUM_PORTS-1:0][NVC-1:0] discard_q;
  logic [NOVC-1:0] out_valid;
  logic [NOVC-1:0] out_abort_due;

  for (genvar r = 0; r < NREC_IN; r++) begin : g_rec_state
    assign rec_valid[r]  = rec[r].valid;
    assign rec_drain[r]  = rec[r].drain;
    assign rec_killed[r] = rec[r].killed;
  end

  for (genvar e = 0; e < NOVC; e++) begin : g_out_state
    assign out_valid[e] = out[e].valid;
    assign out_abort_due[e] = out[e].abort_due;
  end

  lnc_probe_track #(
      .NUM_VC (NUM_VC),
      .NUM_RVC(NUM_RVC)
  ) u_track (
      .clk             (clk),
      .rst_n           (rst_n),
      .fire            (fire),
      .step_rec        (s3_rec),
      .step_out        (s3_out),
      .step_switch     (s3_switch),
      .decision        (decision),
      .rec_valid       (rec_valid),
      .rec_drain       (rec_drain),
      .rec_killed      (rec_killed),
      .drained         (drained),
      .out_valid       (out_valid),
      .out_abort_due   (out_abort_due),
      .front_valid     (front_valid),
      .front_kind      (front_kind),
      .read_valid      (read_valid),
      .read_vc         (read_vc),
      .st_valid        (st_valid),
      .st_vc           (st_vc),
      .st_tail         (st_tail),
      .tail_out        (tail_out),
      .tail_sent       (tail_sent),
      .drain_timer     (drain_timer),
      .abort_timer     (abort_timer),
      .step_got        (s3_got),
      .step_tail_out   (s3_tail_out),
      .step_flit_sent  (s3_flit_sent),
      .record_bind_load(record_bind_load),
      .record_bind_port(record_bind_port),
      .record_bind_vc  (record_bind_vc),
      .record_discard  (record_discard),
      .discard_q       (discard_q)
  );

  // ---------------------------------------------------------------- claims and backoff

  lnc_probe_claim #(
      .STEP_WAIT(other_step_max(NREQ))
  ) u_claim (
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

  // Wake the waiting contexts when a recovery VC opens for a new circuit
  // A VC opens when its data owner's tail was granted, a tag is free and
  // every credit is back, which no pipeline step marks.
  for (genvar h = 0; h < NUM_PORTS * NRV; h++) begin : g_vc_open
    localparam int unsigned E = h * CIRCUIT_TAGS;
    assign vc_open[h] = !(out[E].valid && !tail_sent[E]) && !(out[E+1].valid && !tail_sent[E+1])
        && !(out[E].valid && out[E+1].valid) && out_credit_full[E];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      vc_open_q   <= '1;
      vc_opened_q <= 1'b0;
    end else begin
      vc_open_q   <= vc_open;
      vc_opened_q <= (vc_open & ~vc_open_q) != '0;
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
        .tile           (tile_q),
        .fault_map      (faults.map),
        .backoff_seed   (backoff_seed),
        .wake           (vc_opened_q),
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

  lnc_probe_events #(
      .NCTX(NCTX)
  ) u_events (
      .clk            (clk),
      .rst_n          (rst_n),
      .fire           (fire),
      .launched       (decision.launched),
      .nack           (decision.nack),
      .kill           (decision.kill),
      .context_noticed(context_noticed),
      .context_dropped(context_dropped),
      .events         (events)
  );

  // Fill the reroute cache a cycle after the step
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cache_fill <= 1'b0;
      cache_fill_dst <= '0;
      cache_fill_index <= '0;
      cache_fill_cut <= 1'b0;
    end else begin
      cache_fill <= fire && decision.fill;
      cache_fill_dst <= decision.fill_dst;
      cache_fill_index <= decision.fill_index;
      cache_fill_cut <= decision.fill_cut;
    end
  end

endmodule
