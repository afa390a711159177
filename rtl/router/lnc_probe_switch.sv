// Switch contexts of one input port

module lnc_probe_switch #(
    parameter int unsigned NUM_VC = lnc_pkg::NUM_VC_DEFAULT,
    parameter int unsigned NUM_RVC = lnc_pkg::NUM_RVC_DEFAULT,
    localparam int unsigned NVC = lnc_pkg::NUM_CLASSES * (NUM_VC + NUM_RVC)
) (
    input logic clk,
    input logic rst_n,
    input lnc_pkg::coord_t tile,
    input lnc_pkg::fault_map_t fault_map,
    input logic [lnc_probe_pkg::BACKOFF_W-1:0] backoff_seed,
    input logic [lnc_probe_pkg::BACKOFF_W-1:0] backoff_floor,

    // Port side
    input logic [NVC-1:0] switch_front,
    output logic peek_valid,
    output logic [lnc_pkg::VC_W-1:0] peek_vc,
    input logic peek_grant,
    input logic peek_head_valid,
    input logic peek_poison,
    input lnc_pkg::head_t peek_head,
    output logic [NVC-1:0] bind_load,
    output lnc_pkg::port_e [NVC-1:0] bind_port,
    output logic [NVC-1:0][lnc_pkg::VC_W-1:0] bind_vc,
    output logic [NVC-1:0] hold,
    output logic [NVC-1:0] release_held,
    output logic [NVC-1:0] rewind,
    output logic [NVC-1:0] sink_packet,
    input logic [NVC-1:0] held_none,
    output logic notice_valid,
    output logic [lnc_pkg::VC_W-1:0] notice_vc,
    output lnc_pkg::port_e notice_port,
    output lnc_pkg::head_t notice_head,
    input logic notice_sent,

    // Launch requests and outcomes of the probe pipeline, per class
    output logic [lnc_pkg::NUM_CLASSES-1:0] launch_request,
    output lnc_pkg::head_t [lnc_pkg::NUM_CLASSES-1:0] context_head,
    output logic [lnc_pkg::NUM_CLASSES-1:0][lnc_pkg::ATTEMPT_W-1:0] context_attempt,
    input logic [lnc_pkg::NUM_CLASSES-1:0] action_valid,
    input lnc_probe_pkg::action_e action,
    input lnc_pkg::port_e action_port,
    input logic [lnc_pkg::VC_W-1:0] action_vc,
    output logic [lnc_pkg::NUM_CLASSES-1:0] dropped,
    output logic [lnc_pkg::NUM_CLASSES-1:0] noticed
);
  import lnc_pkg::*;
  import lnc_probe_pkg::*;

  typedef enum logic [3:0] {
    CTX_IDLE,
    CTX_PEEK,
    CTX_HEAD,
    CTX_LAUNCH,
    CTX_SEARCH,
    CTX_BACKOFF,
    CTX_DECERR,
    CTX_NOTICE,
    CTX_SINK,
    CTX_COOL
  } context_state_e;

  localparam int unsigned COOL_W = $clog2(COOLDOWN_CYCLES + 1);
  localparam int unsigned FAILS_W = 3;

  context_state_e [NUM_CLASSES-1:0] state;
  logic [NUM_CLASSES-1:0][VC_W-1:0] context_vc;
  logic [NUM_CLASSES-1:0] bound;
  logic [NUM_CLASSES-1:0] bind_due;
  port_e [NUM_CLASSES-1:0] out_port;
  logic [NUM_CLASSES-1:0][VC_W-1:0] out_vc;
  logic [NUM_CLASSES-1:0] holding;
  logic [NUM_CLASSES-1:0][BACKOFF_W-1:0] backoff;
  logic [NUM_CLASSES-1:0][FAILS_W-1:0] busy_fails;
  logic [NUM_CLASSES-1:0][COOL_W-1:0] cool;
  logic [NUM_CLASSES-1:0] peek_want;
  logic [NUM_CLASSES-1:0][VC_W-1:0] peek_pick;
  logic [NUM_CLASSES-1:0] peek_start;
  logic peek_busy;
  logic peek_last;

  // Per-VC pulses, registered toward the datapath
  logic [NVC-1:0] bind_load_next;
  port_e [NVC-1:0] bind_port_next;
  logic [NVC-1:0][VC_W-1:0] bind_vc_next;
  logic [NVC-1:0] hold_next;
  logic [NVC-1:0] release_next;
  logic [NVC-1:0] rewind_next;
  logic [NVC-1:0] sink_next;
  logic [NUM_CLASSES-1:0] sink_request;
  logic [NUM_CLASSES-1:0] rewind_request;
  logic [NUM_CLASSES-1:0] release_request;
  logic [NUM_CLASSES-1:0] bind_request;

  // Notice toward the failed packet's source
  port_e notice_xy;
  logic notice_dead;
  head_t notice_next;
  coord_t notice_neighbor;

  // Choose a switching head of every class
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_pick
    always_comb begin
      peek_pick[c] = '0;
      peek_want[c] = 1'b0;
      for (int i = NUM_VC - 1; i >= 0; i--) begin
        if (switch_front[normal_vc(1'(c), i, NUM_VC, NUM_RVC)]) begin
          peek_pick[c] = normal_vc(1'(c), i, NUM_VC, NUM_RVC);
          peek_want[c] = state[c] == CTX_IDLE;
        end
      end
    end
  end

  // Share the peek port between the classes
  assign peek_start[0] = !peek_busy && peek_want[0] && (!peek_want[1] || peek_last);
  assign peek_start[1] = !peek_busy && peek_want[1] && !peek_start[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      peek_valid <= 1'b0;
      peek_vc <= '0;
      peek_busy <= 1'b0;
      peek_last <= 1'b0;
    end else if (peek_start != '0) begin
      peek_valid <= 1'b1;
      peek_vc <= peek_start[0] ? peek_pick[0] : peek_pick[1];
      peek_busy <= 1'b1;
      peek_last <= peek_start[1];
    end else if (peek_valid && !peek_grant && !switch_front[peek_vc]) begin
      peek_valid <= 1'b0;
      peek_busy  <= 1'b0;
    end else begin
      if (peek_grant) peek_valid <= 1'b0;
      if (peek_head_valid) peek_busy <= 1'b0;
    end
  end

  // Build the notice of the class 0 context
  assign notice_xy = xy_port(tile, context_head[0].src);
  assign notice_dead = notice_xy != PORT_LOCAL && (fault_map.own_dead[mesh_index(
      notice_xy
  )] || fault_map.neighbor_router_dead[mesh_index(
      notice_xy
  )]);
  assign notice_neighbor = neighbor(tile, notice_xy);

  always_comb begin
    notice_next = '0;
    notice_next.resp = RESP_DECERR;
    notice_next.msg = context_head[0].msg;
    notice_next.ret = context_head[0].ret;
    notice_next.ptype = PKT_NOTICE;
    notice_next.qos = context_head[0].qos;
    notice_next.mclass = 1'b1;
    notice_next.src = context_head[0].dst;
    notice_next.dst = context_head[0].src;
    if (notice_xy == PORT_LOCAL) begin
      notice_next.la_port = PORT_LOCAL;
    end else begin
      notice_next.la_port = xy_port(notice_neighbor, context_head[0].src);
      if (notice_next.la_port != PORT_LOCAL) begin
        notice_next.fault_ahead =
            fault_map.neighbor_dead[mesh_index(notice_xy)][mesh_index(notice_next.la_port)];
      end
    end
  end

  // Run one context per class
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_context
    logic act;
    logic ending;
    logic front;
    logic [FAILS_W-1:0] fails_next;
    logic [BACKOFF_W-1:0] backoff_next;
    logic [2:0] shift;

    assign act = action_valid[c];
    assign front = switch_front[context_vc[c]];

    // Double the backoff after every busy failure
    assign fails_next = busy_fails[c] + FAILS_W'(action == ACT_RETRY_BUSY && busy_fails[c] != '1);
    assign shift = (fails_next > FAILS_W'(BACKOFF_SHIFT_MAX)) ? 3'(BACKOFF_SHIFT_MAX)
                                                              : 3'(fails_next - 1'b1);
    assign backoff_next = (fails_next <= FAILS_W'(1)) ? backoff_seed
                                                      : backoff_floor + (backoff_seed << shift);

    assign launch_request[c] = state[c] == CTX_LAUNCH;
    assign sink_request[c] = (state[c] == CTX_SINK) && front && !rewind_request[c];
    // An attempt that ends before its bind is issued needs no rewind
    assign ending = act && (action == ACT_RETRY || action == ACT_RETRY_BUSY
                            || action == ACT_DECERR || action == ACT_CUT);
    assign bind_request[c] = bind_due[c] && front && !ending;
    assign rewind_request[c] = ending && bound[c];
    assign release_request[c] = act && action == ACT_COMPLETE && bound[c];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        state[c] <= CTX_IDLE;
        context_vc[c] <= '0;
        context_head[c] <= '0;
        context_attempt[c] <= '0;
        bound[c] <= 1'b0;
        bind_due[c] <= 1'b0;
        out_port[c] <= PORT_LOCAL;
        out_vc[c] <= '0;
        holding[c] <= 1'b0;
        backoff[c] <= '0;
        busy_fails[c] <= '0;
        cool[c] <= '0;
      end else begin
        if (bind_request[c]) begin
          bind_due[c] <= 1'b0;
          bound[c] <= 1'b1;
        end

        case (state[c])
          CTX_IDLE: begin
            if (peek_start[c]) begin
              state[c] <= CTX_PEEK;
              context_vc[c] <= peek_pick[c];
            end
          end

          CTX_PEEK: begin
            if (peek_grant) begin
              state[c] <= CTX_HEAD;
            end else if (!front) begin
              state[c] <= CTX_IDLE;
            end
          end

          // Drop a poisoned head, since none of its fields can be trusted
          CTX_HEAD: begin
            if (peek_head_valid) begin
              context_head[c] <= peek_head;
              context_attempt[c] <= '0;
              busy_fails[c] <= '0;
              bound[c] <= 1'b0;
              state[c] <= peek_poison ? CTX_SINK : CTX_LAUNCH;
            end
          end

          CTX_LAUNCH, CTX_SEARCH: begin
            if (act) begin
              case (action)
                ACT_SENT: state[c] <= CTX_SEARCH;
                ACT_COMMIT: begin
                  bind_due[c] <= 1'b1;
                  holding[c]  <= 1'b1;
                  out_port[c] <= action_port;
                  out_vc[c]   <= action_vc;
                end
                ACT_COMPLETE: begin
                  if (!bound[c] && !bind_due[c]) begin
                    bind_due[c] <= 1'b1;
                    out_port[c] <= action_port;
                    out_vc[c]   <= action_vc;
                  end
                  holding[c] <= 1'b0;
                  state[c] <= CTX_COOL;
                  cool[c] <= COOL_W'(COOLDOWN_CYCLES);
                end
                ACT_RETRY, ACT_RETRY_BUSY: begin
                  bound[c] <= 1'b0;
                  bind_due[c] <= 1'b0;
                  busy_fails[c] <= fails_next;
                  backoff[c] <= backoff_next;
                  state[c] <= CTX_BACKOFF;
                end
                ACT_DECERR: begin
                  bound[c] <= 1'b0;
                  bind_due[c] <= 1'b0;
                  holding[c] <= 1'b0;
                  state[c] <= CTX_DECERR;
                end
                default: begin
                  bound[c] <= 1'b0;
                  bind_due[c] <= 1'b0;
                  holding[c] <= 1'b0;
                  state[c] <= CTX_SINK;
                end
              endcase
            end
          end

          CTX_BACKOFF: begin
            if (backoff[c] <= BACKOFF_W'(1)) begin
              context_attempt[c] <= context_attempt[c] + 1'b1;
              state[c] <= CTX_LAUNCH;
            end else begin
              backoff[c] <= backoff[c] - 1'b1;
            end
          end

          // Class 1 packets and notices without a live port are dropped
          CTX_DECERR: begin
            if (c == 0 && !notice_dead) begin
              state[c] <= CTX_NOTICE;
            end else begin
              state[c] <= CTX_SINK;
            end
          end

          CTX_NOTICE: begin
            if (notice_sent) begin
              state[c] <= CTX_COOL;
              cool[c]  <= COOL_W'(COOLDOWN_CYCLES);
            end
          end

          CTX_SINK: begin
            if (sink_request[c]) begin
              state[c] <= CTX_COOL;
              cool[c]  <= COOL_W'(COOLDOWN_CYCLES);
            end
          end

          default: begin
            if (cool[c] == '0 && !bind_due[c] && held_none[context_vc[c]]) begin
              state[c] <= CTX_IDLE;
            end else begin
              cool[c] <= cool[c] - 1'b1;
            end
          end
        endcase
      end
    end

    assign dropped[c] = state[c] == CTX_DECERR && (c == 1 || notice_dead);
    assign noticed[c] = state[c] == CTX_DECERR && c == 0 && !notice_dead;
  end

  // Drive the per-VC controls of every context
  always_comb begin
    bind_load_next = '0;
    bind_port_next = '0;
    bind_vc_next = '0;
    hold_next = '0;
    release_next = '0;
    rewind_next = '0;
    sink_next = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (bind_request[c]) begin
        bind_load_next[context_vc[c]] = 1'b1;
        bind_port_next[context_vc[c]] = out_port[c];
        bind_vc_next[context_vc[c]]   = out_vc[c];
      end
      hold_next[context_vc[c]] |= holding[c] && !(action_valid[c] && action == ACT_COMPLETE);
      release_next[context_vc[c]] |= release_request[c];
      rewind_next[context_vc[c]] |= rewind_request[c];
      sink_next[context_vc[c]] |= sink_request[c];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bind_load <= '0;
      bind_port <= '0;
      bind_vc <= '0;
      hold <= '0;
      release_held <= '0;
      rewind <= '0;
      sink_packet <= '0;
    end else begin
      bind_load <= bind_load_next;
      bind_port <= bind_port_next;
      bind_vc <= bind_vc_next;
      hold <= hold_next;
      release_held <= release_next;
      rewind <= rewind_next;
      sink_packet <= sink_next;
    end
  end

  // Offer the notice until the allocator sends it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      notice_valid <= 1'b0;
      notice_vc <= '0;
      notice_port <= PORT_LOCAL;
      notice_head <= '0;
    end else if (notice_sent) begin
      notice_valid <= 1'b0;
    end else if (state[0] == CTX_NOTICE && !notice_valid) begin
      notice_valid <= 1'b1;
      notice_vc <= context_vc[0];
      notice_port <= notice_xy;
      notice_head <= notice_next;
    end
  end

endmodule
