// Switch context of one normal VC

module lnc_probe_context #(
    parameter logic MCLASS = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input lnc_pkg::coord_t tile,
    input logic [lnc_pkg::NUM_MESH_PORTS-1:0] dead,
    input logic [lnc_probe_pkg::BACKOFF_W-1:0] backoff_seed,
    input logic wake,

    // Head of the context's VC
    input logic front,
    input logic held_none,
    output logic peek_want,
    input logic peek_start,
    input logic peek_grant,
    input logic peek_head_valid,
    input logic peek_poison,
    input lnc_pkg::head_t peek_head,

    // Controls of the context's VC
    output logic bind_request,
    output lnc_pkg::port_e bind_port,
    output logic [lnc_pkg::VC_W-1:0] bind_vc,
    output logic hold_request,
    output logic release_request,
    output logic rewind_request,
    output logic sink_request,

    // Notice toward the failed packet's source
    output logic notice_request,
    output lnc_pkg::port_e notice_port,
    input logic notice_owned,
    input logic notice_sent,

    // Launch request and outcomes of the probe pipeline
    output logic launch_request,
    output lnc_pkg::head_t context_head,
    output logic [lnc_pkg::LAUNCH_SEQ_W-1:0] context_seq,
    output logic context_hold,
    input logic action_valid,
    input lnc_probe_pkg::action_e action,
    input lnc_pkg::port_e action_port,
    input logic [lnc_pkg::VC_W-1:0] action_vc,
    output logic dropped,
    output logic noticed
);
  import lnc_pkg::*;
  import lnc_probe_pkg::*;

  localparam int unsigned COOL_W = $clog2(COOLDOWN_CYCLES + 1);
  localparam int unsigned FAILS_W = 3;
  localparam int unsigned WAITS_W = $clog2(WAIT_LIMIT + 1);

  context_state_e state;
  logic bound;
  logic bind_due;
  logic holding;
  logic [BACKOFF_W-1:0] backoff;
  logic [FAILS_W-1:0] busy_fails;
  logic [WAITS_W-1:0] waits;
  logic [COOL_W-1:0] cool;
  logic ending;
  logic notice_dead;
  logic notice_circuit;
  logic circuit_dead;
  lnc_pkg::head_t notice_head;
  logic [FAILS_W-1:0] fails_next;
  logic [BACKOFF_W-1:0] backoff_next;
  logic [2:0] shift;
  logic wait_over;
  logic busy_failure;
  logic notice_start;
  logic head_start;

  // Find the notice port, which only class 0 uses
  // A notice circuit keeps the dead XY port, so the notice is never allocated
  // a normal VC there.
  assign notice_port = xy_port(tile, notice_circuit ? context_head.dst : context_head.src);
  assign notice_dead = notice_port != PORT_LOCAL && dead[mesh_index(notice_port)];

  // Build the notice that travels by a circuit
  // It takes the top age, so that its claims outrank every other class 1 circuit.
  always_comb begin
    notice_head = '0;
    notice_head.resp = RESP_DECERR;
    notice_head.msg = context_head.msg;
    notice_head.ret = context_head.ret;
    notice_head.ptype = PKT_NOTICE;
    notice_head.qos = context_head.qos;
    notice_head.age = '1;
    notice_head.mclass = 1'b1;
    notice_head.src = context_head.dst;
    notice_head.dst = context_head.src;
  end

  // A notice circuit whose first hop died before the notice left is given up
  // The allocator drops the bound packet, as for any worm toward a dead port.
  assign circuit_dead = notice_circuit && bound && bind_port != PORT_LOCAL && dead[mesh_index(
      bind_port
  )];

  // Count a fifth wait in a row as a busy failure
  assign wait_over = action == ACT_WAIT && waits == WAITS_W'(WAIT_LIMIT);
  assign busy_failure = action == ACT_RETRY_BUSY || wait_over;

  // Double the backoff after every busy failure, up to four times the seed
  assign fails_next = busy_fails + FAILS_W'(busy_failure && busy_fails != '1);
  assign shift = (fails_next > FAILS_W'(BACKOFF_SHIFT_MAX + 1)) ? 3'(BACKOFF_SHIFT_MAX)
                                                                : 3'(fails_next - 1'b1);
  assign backoff_next = busy_failure ? backoff_seed << shift : backoff_seed;

  // Start a notice circuit when the notice port is dead here
  assign notice_start = !MCLASS && !notice_circuit && notice_dead && state == CTX_DECERR;

  assign head_start = state == CTX_HEAD && peek_head_valid;

  assign peek_want = state == CTX_IDLE && front;
  assign launch_request = state == CTX_LAUNCH;
  assign notice_request = state == CTX_NOTICE && !circuit_dead;
  assign sink_request = state == CTX_SINK && front && !rewind_request;

  // An attempt that ends before its bind is issued needs no rewind
  assign ending = action_valid && (action == ACT_RETRY || action == ACT_RETRY_BUSY
                                   || action == ACT_DECERR || action == ACT_CUT);
  assign bind_request = bind_due && front && !ending && (!notice_circuit || notice_owned);
  assign rewind_request = ending && bound;
  assign release_request = action_valid && action == ACT_COMPLETE && bound;
  assign hold_request = holding && !(action_valid && action == ACT_COMPLETE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= CTX_IDLE;
      context_head <= '0;
      context_seq <= '0;
      context_hold <= 1'b0;
      bound <= 1'b0;
      bind_due <= 1'b0;
      bind_port <= PORT_LOCAL;
      bind_vc <= '0;
      holding <= 1'b0;
      notice_circuit <= 1'b0;
      backoff <= '0;
      busy_fails <= '0;
      waits <= '0;
      cool <= '0;
    end else begin
      if (bind_request) begin
        bind_due <= 1'b0;
        bound <= 1'b1;
      end

      // Raise the rank age of a packet at every busy failure
      if (action_valid && busy_failure && context_head.age != '1) begin
        context_head.age <= context_head.age + 1'b1;
      end

      case (state)
        CTX_IDLE: begin
          if (peek_start) state <= CTX_PEEK;
        end

        CTX_PEEK: begin
          if (peek_grant) begin
            state <= CTX_HEAD;
          end else if (!front) begin
            state <= CTX_IDLE;
          end
        end

        // Wait for the peeked head, which the packet start below takes
        CTX_HEAD: ;

        CTX_LAUNCH, CTX_SEARCH: begin
          if (action_valid) begin
            waits <= '0;
            case (action)
              ACT_SENT: state <= CTX_SEARCH;
              // A notice circuit binds at COMPLETE, so its notice is never held
              ACT_COMMIT: begin
                if (!notice_circuit) begin
                  bind_due  <= 1'b1;
                  holding   <= 1'b1;
                  bind_port <= action_port;
                  bind_vc   <= action_vc;
                end
              end
              ACT_COMPLETE: begin
                if (!bound && !bind_due) begin
                  bind_due  <= 1'b1;
                  bind_port <= action_port;
                  bind_vc   <= action_vc;
                end
                holding <= 1'b0;
                state <= notice_circuit ? CTX_NOTICE : CTX_COOL;
                cool <= COOL_W'(COOLDOWN_CYCLES);
              end
              ACT_RETRY, ACT_RETRY_BUSY: begin
                bound <= 1'b0;
                bind_due <= 1'b0;
                busy_fails <= fails_next;
                backoff <= backoff_next;
                state <= CTX_BACKOFF;
              end
              // Wait for this router's own circuits without counting a failure
              ACT_WAIT: begin
                if (wait_over) begin
                  busy_fails <= fails_next;
                  backoff <= backoff_next;
                  state <= CTX_BACKOFF;
                end else begin
                  waits   <= waits + 1'b1;
                  backoff <= BACKOFF_W'(WAIT_CYCLES);
                  state   <= CTX_WAIT;
                end
              end
              ACT_DECERR: begin
                bound <= 1'b0;
                bind_due <= 1'b0;
                holding <= 1'b0;
                state <= CTX_DECERR;
              end
              default: begin
                bound <= 1'b0;
                bind_due <= 1'b0;
                holding <= 1'b0;
                state <= CTX_SINK;
              end
            endcase
          end
        end

        CTX_BACKOFF: begin
          if (backoff <= BACKOFF_W'(1)) begin
            context_seq <= context_seq + 1'b1;
            context_hold <= 1'b1;
            state <= CTX_LAUNCH;
          end else begin
            backoff <= backoff - 1'b1;
          end
        end

        CTX_WAIT: begin
          if (wake || backoff <= BACKOFF_W'(1)) begin
            state <= CTX_LAUNCH;
          end else begin
            backoff <= backoff - 1'b1;
          end
        end

        // Class 1 packets and notices that fail are dropped
        // A notice whose port is dead here launches its own circuit as a
        // class 1 packet of this router.
        CTX_DECERR: begin
          if (MCLASS || notice_circuit) begin
            state <= CTX_SINK;
          end else if (!notice_dead) begin
            state <= CTX_NOTICE;
          end
        end

        // Withdraw a notice whose port dies while it waits for its grant
        // It starts its circuit from CTX_DECERR a cycle later, so the allocator's
        // late send reaches the state and not the enable of the context head.
        CTX_NOTICE: begin
          if (notice_sent || circuit_dead) begin
            state <= CTX_COOL;
            cool  <= COOL_W'(COOLDOWN_CYCLES);
          end else if (!notice_circuit && notice_dead) begin
            state <= CTX_DECERR;
          end
        end

        CTX_SINK: begin
          if (sink_request) begin
            state <= CTX_COOL;
            cool  <= COOL_W'(COOLDOWN_CYCLES);
          end
        end

        default: begin
          if (cool == '0 && !bind_due && held_none) begin
            state <= CTX_IDLE;
          end else if (cool != '0) begin
            cool <= cool - 1'b1;
          end
        end
      endcase

      // Start a packet from the peeked head or as a notice circuit
      // A notice circuit is a class 1 packet of this router. A poisoned head is
      // dropped, since none of its fields can be trusted.
      if (head_start || notice_start) begin
        context_head <= notice_start ? notice_head : peek_head;
        context_seq <= context_seq + 1'b1;
        context_hold <= 1'b0;
        busy_fails <= '0;
        waits <= '0;
        bound <= 1'b0;
        notice_circuit <= notice_start;
        state <= (head_start && peek_poison) ? CTX_SINK : CTX_LAUNCH;
      end
    end
  end

  assign dropped = (state == CTX_DECERR && (MCLASS || notice_circuit))
      || (state == CTX_NOTICE && circuit_dead && !notice_sent);
  // Count a notice when it leaves, so a notice circuit that fails counts as a drop only
  assign noticed = notice_sent;

endmodule
