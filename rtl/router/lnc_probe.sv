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
  localparam int unsigned NSW = NUM_PORTS * NUM_CLASSES;
  localparam int unsigned NREC = NREC_IN + NSW;
  localparam int unsigned NOVC = NUM_PORTS * NRV;
  localparam int unsigned NREQ = NREC + NOVC;
  localparam int unsigned REQ_W = $clog2(NREQ);
  localparam int unsigned RV_W = $clog2(NRV);
  localparam int unsigned TXQ_DEPTH = 4;
  localparam int unsigned TXQ_COUNT_W = $clog2(TXQ_DEPTH + 1);
  localparam int unsigned DRAIN_W = $clog2(DRAIN_CYCLES + 1);
  localparam int unsigned ABORT_W = $clog2(ABORT_DELAY + 1);

  // ---------------------------------------------------------------- tables

  rec_t [NREC-1:0] rec;
  ovc_t [NOVC-1:0] out;
  claim_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] claim;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][BACKOFF_W-1:0] claim_timer;

  // Datapath progress seen by the monitors
  logic [NREC_IN-1:0] got;
  logic [NREC_IN-1:0] tail_out;
  logic [NREC_IN-1:0][DRAIN_W-1:0] drain_timer;
  logic [NOVC-1:0] flit_sent;
  logic [NOVC-1:0] tail_sent;
  logic [NOVC-1:0][ABORT_W-1:0] abort_timer;

  // Messages waiting for the pipeline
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

  // Switch contexts
  head_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] context_head;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][ATTEMPT_W-1:0] context_attempt;
  head_t [NSW-1:0] switch_head;
  logic [NSW-1:0][ATTEMPT_W-1:0] switch_attempt;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] launch_request;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] action_valid;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] context_dropped;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] context_noticed;
  action_e action_q;
  port_e action_port_q;
  logic [VC_W-1:0] action_vc_q;
  logic [NSW-1:0] action_hot_q;

  // Fault state
  logic [3:0] dead;
  logic [3:0] own_dead;

  // Backoff and claim timing
  logic [15:0] lfsr;
  logic [BACKOFF_W-1:0] backoff_seed;
  logic [BACKOFF_W-1:0] backoff_floor;
  logic [BACKOFF_W-1:0] claim_timeout;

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
      localparam int unsigned P = (r - NREC_IN) / NUM_CLASSES;
      localparam int unsigned C = (r - NREC_IN) % NUM_CLASSES;
      assign rec_port[r] = 3'(P);
      assign rec_class[r] = 1'(C);
      assign rec_vc[r] = '0;
    end
  end

  for (genvar e = 0; e < NOVC; e++) begin : g_out_facts
    localparam int unsigned Q = e / NRV;
    localparam int unsigned RV = e % NRV;
    assign out_port[e] = 3'(Q);
    assign out_vc[e] = recovery_vc(1'(RV / NUM_RVC), RV % NUM_RVC, NUM_VC, NUM_RVC);
    assign out_credit_full[e] = pout[Q].credit_full[out_vc[e]];
  end

  function automatic logic [RV_W-1:0] rv_of(logic [VC_W-1:0] vc);
    logic mclass;
    logic [VC_W-1:0] offset;
    mclass = vc_class(vc, NUM_VC, NUM_RVC);
    offset = vc - (mclass ? VC_W'(NUM_VC + NUM_RVC) : '0) - VC_W'(NUM_VC);
    return RV_W'(mclass ? offset + VC_W'(NUM_RVC) : offset);
  endfunction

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

  for (genvar r = 0; r < NREC_IN; r++) begin : g_rec_request
    logic front;
    assign front = front_valid[rec_port[r]][rec_vc[r]];

    always_comb begin
      request_kind[r] = EV_NONE;
      if (abort_flag[r]) begin
        request_kind[r] = EV_ABORT;
      end else if (rec[r].valid && !rec[r].indead && own_dead[rec_port[r]-1]) begin
        request_kind[r] = EV_INDEAD;
      end else if (rec[r].drain && drain_timer[r] == '0 && !front) begin
        request_kind[r] = EV_DRAIN;
      end else if (rec[r].valid && !rec[r].killed && rec[r].cpl && tail_out[r]) begin
        request_kind[r] = EV_RELEASE;
      end else if (arrival_valid[r] && !rec[r].valid && !rec[r].drain) begin
        request_kind[r] = EV_PROBE;
      end
    end
  end

  for (genvar s = 0; s < NSW; s++) begin : g_switch_request
    assign request_kind[NREC_IN+s] = launch_request[s/NUM_CLASSES][s%NUM_CLASSES] ? EV_LAUNCH
                                                                                 : EV_NONE;
  end

  for (genvar e = 0; e < NOVC; e++) begin : g_out_request
    logic link_dead;
    assign link_dead = out_port[e] != 3'(PORT_LOCAL) && own_dead[out_port[e]-1];

    always_comb begin
      request_kind[NREC+e] = EV_NONE;
      if (ack_count[e] != '0) begin
        request_kind[NREC+e] = EV_ACK;
      end else if (term_valid[e]) begin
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

  lnc_rr_arb #(
      .N(NREQ)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (request),
      .advance(!stall),
      .grant  (pick)
  );

  always_comb begin
    pick_id = '0;
    for (int i = 0; i < NREQ; i++) begin
      if (pick[i]) pick_id = REQ_W'(i);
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
      s1_kind <= request_kind[pick_id];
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
  logic [REC_W-1:0] s1_rec;
  logic [OVC_W-1:0] s1_out;
  coord_t s1_dst;
  logic cache_hit;
  logic [1:0] cache_index;
  logic cache_fill;
  coord_t cache_fill_dst;
  logic [1:0] cache_fill_index;

  // Find the record of the event and its destination
  always_comb begin
    s1_rec = '0;
    s1_out = '0;
    s1_dst = '0;
    if (s1_id < REQ_W'(NREC_IN)) begin
      s1_rec = REC_W'(s1_id);
      s1_dst = arrival_head[s1_id].dst;
    end else if (s1_id < REQ_W'(NREC)) begin
      s1_rec = REC_W'(s1_id);
      s1_dst = switch_head[s1_id-REQ_W'(NREC_IN)].dst;
    end else begin
      s1_out = OVC_W'(s1_id - REQ_W'(NREC));
      s1_rec = out[s1_out].src;
      s1_dst = out[s1_out].owner.dst;
    end
  end

  lnc_route_cache u_cache (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (faults.changed),
      .lookup_dst  (s1_dst),
      .lookup_hit  (cache_hit),
      .lookup_index(cache_index),
      .fill_valid  (cache_fill),
      .fill_dst    (cache_fill_dst),
      .fill_index  (cache_fill_index)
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
    end else if (!stall) begin
      s2_valid <= s1_valid;
      s2_id <= s1_id;
      s2_kind <= s1_kind;
      s2_rec <= s1_rec;
      s2_out <= s1_out;
      s2_cached <= cache_hit;
      s2_cached_index <= cache_index;
    end
  end

  // Mask an entry until its step has landed
  // A switch context sees the outcome of its step one cycle after the step, so
  // the entry of the step just taken stays masked for one more cycle.
  logic s3_valid;
  logic [REQ_W-1:0] s3_id;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
      s3_id <= '0;
    end else begin
      s3_valid <= fire;
      s3_id <= s2_id;
    end
  end

  always_comb begin
    in_flight = '0;
    if (s1_valid) in_flight[s1_id] = 1'b1;
    if (s2_valid) in_flight[s2_id] = 1'b1;
    if (s3_valid) in_flight[s3_id] = 1'b1;
  end

  // ---------------------------------------------------------------- stage 3: decide

  decision_t decision;

  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  protocol_error_t protocol_error;
  /* verilator lint_on UNUSEDSIGNAL */
  logic s2_switch;
  logic [REC_W-1:0] s2_context;
  logic [NUM_MESH_PORTS-1:0][TXQ_COUNT_W-1:0] txq_count;
  logic [NUM_MESH_PORTS-1:0] txq_room;

  assign s2_switch  = s2_rec >= REC_W'(NREC_IN);
  assign s2_context = s2_rec - REC_W'(NREC_IN);

  lnc_probe_decide #(
      .NUM_VC (NUM_VC),
      .NUM_RVC(NUM_RVC)
  ) u_decide (
      .tile           (tile),
      .probe_ttl      (cfg.probe_ttl),
      .detour_limit   (cfg.detour_limit),
      .k_distance     (cfg.k_distance),
      .dead           (dead),
      .own_dead       (own_dead),
      .kind           (s2_kind),
      .is_switch      (s2_switch),
      .rec_index      (s2_rec),
      .rec_read       (rec[s2_rec]),
      .rec_port       (rec_port[s2_rec]),
      .rec_class      (rec_class[s2_rec]),
      .rec_vc         (rec_vc[s2_rec]),
      .rec_got        (got[s2_rec[$clog2(NREC_IN)-1:0]]),
      .rec_tail_out   (tail_out[s2_rec[$clog2(NREC_IN)-1:0]]),
      .arrival        (arrival_head[s2_rec[$clog2(NREC_IN)-1:0]]),
      .context_head   (switch_head[s2_context]),
      .context_attempt(switch_attempt[s2_context]),
      .out_index      (s2_out),
      .out_port       (out_port[s2_out]),
      .out_vc         (out_vc[s2_out]),
      .out_flit_sent  (flit_sent[s2_out]),
      .ack_d          (ack_next_d[s2_out]),
      .term           (term_msg[s2_out]),
      .cached         (s2_cached),
      .cached_index   (s2_cached_index),
      .table_out      (out),
      .table_port     (out_port),
      .table_vc       (out_vc),
      .credit_full    (out_credit_full),
      .tail_sent      (tail_sent),
      .claim          (claim),
      .decision       (decision),
      .error          (protocol_error)
  );

  // Stall while a message queue could not take this step's messages
  always_comb begin
    for (int m = 0; m < NUM_MESH_PORTS; m++) begin
      txq_room[m] = txq_count[m] <= TXQ_COUNT_W'(TXQ_DEPTH - 2);
    end
  end

  assign stall = s2_valid && (txq_room != '1);
  assign fire  = s2_valid && !stall;

  // ---------------------------------------------------------------- table writes

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec <= '0;
    end else if (fire && decision.rec_we) begin
      rec[s2_rec] <= decision.rec_data;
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

  // Count the delays of drains and ABORTs
  for (genvar r = 0; r < NREC_IN; r++) begin : g_drain
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        drain_timer[r] <= '0;
      end else if (fire && decision.rec_we && s2_rec == REC_W'(r) && decision.rec_data.drain
                   && !rec[r].drain) begin
        drain_timer[r] <= DRAIN_W'(DRAIN_CYCLES);
      end else if (drain_timer[r] != '0) begin
        drain_timer[r] <= drain_timer[r] - 1'b1;
      end
    end
  end

  for (genvar e = 0; e < NOVC; e++) begin : g_abort_timer
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        abort_timer[e] <= '0;
      end else if (fire && decision.mod_we && decision.mod_index == OVC_W'(e)
                   && decision.mod_data.abort_due && !out[e].abort_due) begin
        abort_timer[e] <= ABORT_W'(ABORT_DELAY);
      end else if (abort_timer[e] != '0) begin
        abort_timer[e] <= abort_timer[e] - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------- message flags

  for (genvar r = 0; r < NREC_IN; r++) begin : g_rec_flags
    localparam int unsigned M = r / NRV;
    localparam int unsigned RV = r % NRV;
    logic probe_here;
    logic abort_here;
    logic consumed;

    assign probe_here = probe_valid[M] && rv_of(
        probe_vc[M]
    ) == RV_W'(RV) && vc_is_recovery(
        probe_vc[M], NUM_VC, NUM_RVC
    );
    assign abort_here = rx_valid[M] && rx_msg[M].op == CIRC_ABORT && rv_of(
        rx_msg[M].vc
    ) == RV_W'(RV);
    assign consumed = fire && s2_rec == REC_W'(r);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        arrival_valid[r] <= 1'b0;
        abort_flag[r] <= 1'b0;
      end else begin
        arrival_valid[r] <= probe_here || (arrival_valid[r]
                                           && !(consumed && decision.clear_arrival));
        abort_flag[r] <= abort_here || (abort_flag[r] && !(consumed && decision.clear_abort));
      end
    end

    always_ff @(posedge clk) begin
      if (probe_here) arrival_head[r] <= probe_head[M];
    end
  end

  for (genvar e = 0; e < NOVC; e++) begin : g_out_flags
    localparam int unsigned Q = e / NRV;
    localparam int unsigned RV = e % NRV;
    logic ack_here;
    logic term_here;
    logic consume_ack;
    logic [ACK_COUNT_W-1:0] count_after;

    if (Q == 0) begin : g_local
      assign ack_here  = 1'b0;
      assign term_here = 1'b0;
    end else begin : g_mesh
      assign ack_here = rx_valid[Q-1] && rx_msg[Q-1].op == CIRC_ACK && rv_of(
          rx_msg[Q-1].vc
      ) == RV_W'(RV);
      assign term_here = rx_valid[Q-1] && rv_of(
          rx_msg[Q-1].vc
      ) == RV_W'(RV) && (rx_msg[Q-1].op == CIRC_COMPLETE || rx_msg[Q-1].op == CIRC_NACK ||
                         rx_msg[Q-1].op == CIRC_KILL);
    end

    assign consume_ack = fire && s2_out == OVC_W'(e) && decision.consume_ack;
    assign count_after = ack_count[e] - ACK_COUNT_W'(consume_ack);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ack_count[e]  <= '0;
        ack_next_d[e] <= '0;
        term_valid[e] <= 1'b0;
        term_msg[e]   <= '0;
      end else begin
        ack_count[e] <= count_after + ACK_COUNT_W'(ack_here);
        if (ack_here && count_after == '0) begin
          ack_next_d[e] <= 3'(Q == 0 ? 0 : rx_msg[(Q==0)?0 : Q-1].info);
        end else if (consume_ack) begin
          ack_next_d[e] <= ack_next_d[e] - 1'b1;
        end
        if (term_here) begin
          term_valid[e] <= 1'b1;
          term_msg[e]   <= rx_msg[(Q==0)?0 : Q-1];
        end else if (fire && s2_out == OVC_W'(e) && decision.clear_term) begin
          term_valid[e] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------- datapath monitors

  for (genvar r = 0; r < NREC_IN; r++) begin : g_rec_monitor
    logic front;
    logic tail_read;
    assign front = front_valid[rec_port[r]][rec_vc[r]];
    assign tail_read = read_valid[rec_port[r]] && read_vc[rec_port[r]] == rec_vc[r]
        && front_kind[rec_port[r]][rec_vc[r]][1];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        got[r] <= 1'b0;
        tail_out[r] <= 1'b0;
      end else if (fire && s2_rec == REC_W'(r) && decision.init_rec) begin
        got[r] <= 1'b0;
        tail_out[r] <= 1'b0;
      end else if (rec[r].valid) begin
        got[r] <= got[r] || front;
        tail_out[r] <= tail_out[r] || tail_read;
      end
    end
  end

  for (genvar e = 0; e < NOVC; e++) begin : g_out_monitor
    logic granted;
    assign granted = st_valid[out_port[e]] && st_vc[out_port[e]] == out_vc[e];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        flit_sent[e] <= 1'b0;
        tail_sent[e] <= 1'b0;
      end else if (fire && decision.alloc_we && decision.alloc_index == OVC_W'(e)) begin
        flit_sent[e] <= 1'b0;
        tail_sent[e] <= 1'b0;
      end else if (out[e].valid) begin
        flit_sent[e] <= flit_sent[e] || granted;
        tail_sent[e] <= tail_sent[e] || (granted && st_tail[out_port[e]]);
      end
    end
  end

  // ---------------------------------------------------------------- claims

  assign claim_timeout = BACKOFF_W'({cfg.probe_ttl, 3'b000}) + BACKOFF_W'({cfg.backoff_limit, 2'b00});

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_claim_port
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_claim_class
      logic here;
      assign here = fire && decision.claim_class == 1'(c);

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          claim[p][c] <= '0;
          claim_timer[p][c] <= '0;
        end else if (here && decision.claim_clear[p]) begin
          claim[p][c] <= '0;
        end else if (here && decision.claim_set[p]) begin
          claim[p][c] <= decision.claim_data;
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

  // ---------------------------------------------------------------- backoff

  // Scale a free-running LFSR into 1 to BACKOFF_LIMIT with a small product
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lfsr <= 16'hACE1;
      backoff_seed <= BACKOFF_W'(1);
      backoff_floor <= '0;
    end else begin
      lfsr <= {lfsr[14:0], lfsr[15] ^ lfsr[13] ^ lfsr[12] ^ lfsr[10]};
      backoff_seed <= BACKOFF_W'((16'(lfsr[7:0]) * 16'(cfg.backoff_limit)) >> 8) + 1'b1;
      backoff_floor <= BACKOFF_W'({cfg.probe_ttl, 4'b0000}) + BACKOFF_W'(HOLD_SLACK)
          + BACKOFF_W'({cfg.backoff_limit, 2'b00});
    end
  end

  // ---------------------------------------------------------------- switch contexts

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      action_hot_q <= '0;
      action_q <= ACT_SENT;
      action_port_q <= PORT_LOCAL;
      action_vc_q <= '0;
    end else begin
      action_hot_q <= '0;
      if (fire && decision.act && s2_switch) begin
        action_hot_q[s2_context[$clog2(NSW)-1:0]] <= 1'b1;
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
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
      assign action_valid[p][c] = action_hot_q[p*NUM_CLASSES+c];
      assign switch_head[p*NUM_CLASSES+c] = context_head[p][c];
      assign switch_attempt[p*NUM_CLASSES+c] = context_attempt[p][c];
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
        .backoff_floor  (backoff_floor),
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
        .context_attempt(context_attempt[p]),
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
      if (fire && decision.bind_valid && !s2_switch) begin
        record_bind_load[decision.bind_in_port][decision.bind_in_vc] <= 1'b1;
        record_bind_port[decision.bind_in_port][decision.bind_in_vc] <= decision.bind_out_port;
        record_bind_vc[decision.bind_in_port][decision.bind_in_vc]   <= decision.bind_out_vc;
      end
    end
  end

  logic [NUM_PORTS-1:0][NVC-1:0] discard_next;

  always_comb begin
    discard_next = '0;
    for (int r = 0; r < NREC_IN; r++) begin
      discard_next[rec_port[r]][rec_vc[r]] |= rec[r].killed || rec[r].drain;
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

  for (genvar m = 0; m < NUM_MESH_PORTS; m++) begin : g_tx
    logic up_here;
    logic forward_here;
    logic first_valid;
    circ_msg_t first_msg;
    logic second_valid;
    circ_msg_t second_msg;
    logic head_valid;
    circ_msg_t head_msg;
    logic probe_push;
    logic probe_out_valid;
    logic [VC_W+HEAD_W-1:0] probe_out;

    // Queue at most three messages of one step, upstream ones first
    assign up_here = fire && decision.up_mesh == 2'(m);
    assign forward_here = fire && decision.forward && decision.forward_mesh == 2'(m);
    assign first_valid = (up_here && decision.up_first) || forward_here;
    assign first_msg = (up_here && decision.up_first) ? decision.up_first_msg
                                                      : decision.forward_msg;
    assign second_valid = up_here && decision.up_second;
    assign second_msg = decision.up_second_msg;

    lnc_probe_fifo #(
        .WIDTH($bits(circ_msg_t)),
        .DEPTH(TXQ_DEPTH)
    ) u_txq (
        .clk        (clk),
        .rst_n      (rst_n),
        .flush      (1'b0),
        .push_first (first_valid),
        .data_first (first_msg),
        .push_second(second_valid),
        .data_second(second_msg),
        .pop        (tx_circ[m].ready),
        .valid      (head_valid),
        .data       (head_msg),
        .count      (txq_count[m])
    );

    assign tx_circ[m].msg = head_valid ? head_msg : circ_msg_t'('0);

    // Queue probes per output; each holds its own output VC, so NRV entries suffice
    assign probe_push = fire && decision.probe && decision.probe_mesh == 2'(m);

    lnc_probe_fifo #(
        .WIDTH(VC_W + HEAD_W),
        .DEPTH(NRV)
    ) u_probeq (
        .clk        (clk),
        .rst_n      (rst_n),
        .flush      (own_dead[m]),
        .push_first (probe_push && !own_dead[m]),
        .data_first ({decision.probe_vc, decision.probe_head}),
        .push_second(1'b0),
        .data_second('0),
        .pop        (pout[m+1].send_ready),
        .valid      (probe_out_valid),
        .data       (probe_out),
        .count      ()
    );

    assign pout[m+1].send_valid = probe_out_valid;
    assign pout[m+1].send_vc = probe_out[VC_W+HEAD_W-1:HEAD_W];
    assign pout[m+1].send_head = head_t'(probe_out[HEAD_W-1:0]);
  end

  assign pout[PORT_LOCAL].send_valid = 1'b0;
  assign pout[PORT_LOCAL].send_vc = '0;
  assign pout[PORT_LOCAL].send_head = '0;

  // ---------------------------------------------------------------- events

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events <= '0;
      cache_fill <= 1'b0;
      cache_fill_dst <= '0;
      cache_fill_index <= '0;
    end else begin
      events.launched <= fire && decision.launched;
      events.nack <= fire && decision.nack;
      events.kill <= fire && decision.kill;
      events.decerr_notice <= context_noticed != '0;
      events.class1_dropped <= context_dropped != '0;
      cache_fill <= fire && decision.fill;
      cache_fill_dst <= decision.fill_dst;
      cache_fill_index <= decision.fill_index;
    end
  end

endmodule
