// Switch contexts of one input port

module lnc_probe_switch #(
    parameter int unsigned NUM_VC = lnc_pkg::NUM_VC_DEFAULT,
    parameter int unsigned NUM_RVC = lnc_pkg::NUM_RVC_DEFAULT,
    localparam int unsigned NVC = lnc_pkg::NUM_CLASSES * (NUM_VC + NUM_RVC),
    localparam int unsigned NCTX = lnc_pkg::NUM_CLASSES * NUM_VC
) (
    input logic clk,
    input logic rst_n,
    input lnc_pkg::coord_t tile,
    input lnc_pkg::fault_map_t fault_map,
    input logic [lnc_probe_pkg::BACKOFF_W-1:0] backoff_seed,
    input logic wake,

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

    // Launch requests and outcomes of the probe pipeline, per context
    output logic [NCTX-1:0] launch_request,
    output lnc_pkg::head_t [NCTX-1:0] context_head,
    output logic [NCTX-1:0][lnc_pkg::LAUNCH_SEQ_W-1:0] context_seq,
    output logic [NCTX-1:0] context_hold,
    input logic [NCTX-1:0] action_valid,
    input lnc_probe_pkg::action_e action,
    input lnc_pkg::port_e action_port,
    input logic [lnc_pkg::VC_W-1:0] action_vc,
    output logic [NCTX-1:0] dropped,
    output logic [NCTX-1:0] noticed
);
  import lnc_pkg::*;

  // Fixed VC of every context
  logic [NCTX-1:0][VC_W-1:0] context_vc;
  logic [NCTX-1:0] context_front;

  // Requests of the contexts
  logic [NCTX-1:0] peek_want;
  logic [NCTX-1:0] peek_start;
  logic [NCTX-1:0] peek_owner;
  logic [NCTX-1:0] bind_request;
  port_e [NCTX-1:0] context_bind_port;
  logic [NCTX-1:0][VC_W-1:0] context_bind_vc;
  logic [NCTX-1:0] hold_request;
  logic [NCTX-1:0] release_request;
  logic [NCTX-1:0] rewind_request;
  logic [NCTX-1:0] sink_request;
  logic [NCTX-1:0] notice_request;
  port_e [NCTX-1:0] context_notice_port;
  logic peek_busy;

  // Notice selection
  logic [NCTX-1:0] notice_pick;
  logic [NCTX-1:0] notice_owner;
  logic notice_cancel;
  logic [VC_W-1:0] notice_context_vc;
  // A notice copies only the identity fields of the failed head.
  /* verilator lint_off UNUSEDSIGNAL */
  head_t notice_source;
  /* verilator lint_on UNUSEDSIGNAL */
  port_e notice_xy;
  coord_t notice_neighbor;
  head_t notice_next;

  for (genvar k = 0; k < NCTX; k++) begin : g_context
    localparam logic MCLASS = 1'(k / NUM_VC);
    localparam logic [VC_W-1:0] VC = normal_vc(MCLASS, k % NUM_VC, NUM_VC, NUM_RVC);

    assign context_vc[k] = VC;
    assign context_front[k] = switch_front[VC];

    lnc_probe_context #(
        .MCLASS(MCLASS)
    ) u_context (
        .clk            (clk),
        .rst_n          (rst_n),
        .tile           (tile),
        .dead           (fault_map.own_dead | fault_map.neighbor_router_dead),
        .backoff_seed   (backoff_seed),
        .wake           (wake),
        .front          (context_front[k]),
        .held_none      (held_none[VC]),
        .peek_want      (peek_want[k]),
        .peek_start     (peek_start[k]),
        .peek_grant     (peek_grant && peek_owner[k]),
        .peek_head_valid(peek_head_valid && peek_owner[k]),
        .peek_poison    (peek_poison),
        .peek_head      (peek_head),
        .bind_request   (bind_request[k]),
        .bind_port      (context_bind_port[k]),
        .bind_vc        (context_bind_vc[k]),
        .hold_request   (hold_request[k]),
        .release_request(release_request[k]),
        .rewind_request (rewind_request[k]),
        .sink_request   (sink_request[k]),
        .notice_request (notice_request[k]),
        .notice_port    (context_notice_port[k]),
        .notice_owned   (notice_valid && notice_owner[k]),
        .notice_sent    (notice_sent && notice_owner[k]),
        .launch_request (launch_request[k]),
        .context_head   (context_head[k]),
        .context_seq    (context_seq[k]),
        .context_hold   (context_hold[k]),
        .action_valid   (action_valid[k]),
        .action         (action),
        .action_port    (action_port),
        .action_vc      (action_vc),
        .dropped        (dropped[k]),
        .noticed        (noticed[k])
    );
  end

  // Share the peek port among the contexts
  lnc_rr_arb #(
      .N(NCTX)
  ) u_peek_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (peek_want & {NCTX{!peek_busy}}),
      .advance(!peek_busy),
      .grant  (peek_start)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      peek_valid <= 1'b0;
      peek_vc <= '0;
      peek_busy <= 1'b0;
      peek_owner <= '0;
    end else if (peek_start != '0) begin
      peek_valid <= 1'b1;
      peek_busy  <= 1'b1;
      peek_owner <= peek_start;
      for (int k = 0; k < NCTX; k++) begin
        if (peek_start[k]) peek_vc <= context_vc[k];
      end
    end else if (peek_valid && !peek_grant && (peek_owner & context_front) == '0) begin
      peek_valid <= 1'b0;
      peek_busy  <= 1'b0;
    end else begin
      if (peek_grant) peek_valid <= 1'b0;
      if (peek_head_valid) peek_busy <= 1'b0;
    end
  end

  // Pick one context with a notice, lowest first
  always_comb begin
    notice_pick = '0;
    for (int k = NCTX - 1; k >= 0; k--) begin
      if (notice_request[k]) begin
        notice_pick = '0;
        notice_pick[k] = 1'b1;
      end
    end
  end

  // Select the chosen context's head and port
  always_comb begin
    notice_source = '0;
    notice_xy = PORT_LOCAL;
    notice_context_vc = '0;
    for (int k = 0; k < NCTX; k++) begin
      if (notice_pick[k]) begin
        notice_source = context_head[k];
        notice_xy = context_notice_port[k];
        notice_context_vc = context_vc[k];
      end
    end
  end

  // Build the notice of the chosen context
  assign notice_neighbor = neighbor(tile, notice_xy);

  always_comb begin
    notice_next = '0;
    notice_next.resp = RESP_DECERR;
    notice_next.msg = notice_source.msg;
    notice_next.ret = notice_source.ret;
    notice_next.ptype = PKT_NOTICE;
    notice_next.qos = notice_source.qos;
    notice_next.mclass = 1'b1;
    notice_next.src = notice_source.dst;
    notice_next.dst = notice_source.src;
    if (notice_xy == PORT_LOCAL) begin
      notice_next.la_port = PORT_LOCAL;
    end else begin
      notice_next.la_port = xy_port(notice_neighbor, notice_source.src);
      if (notice_next.la_port != PORT_LOCAL) begin
        notice_next.fault_ahead =
            fault_map.neighbor_dead[mesh_index(notice_xy)][mesh_index(notice_next.la_port)];
      end
    end

    // A notice circuit's context already holds its notice
    if (notice_source.ptype == PKT_NOTICE) notice_next = notice_source;
  end

  // Offer the notice until the allocator sends it or its context gives it up
  // A context gives up its offer only when the notice port has died, and
  // then sends the notice by a circuit or drops it.
  assign notice_cancel = notice_valid && (notice_owner & notice_request) == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      notice_valid <= 1'b0;
      notice_owner <= '0;
    end else if (notice_sent || notice_cancel) begin
      notice_valid <= 1'b0;
      notice_owner <= '0;
    end else if (notice_pick != '0 && !notice_valid) begin
      notice_valid <= 1'b1;
      notice_owner <= notice_pick;
    end
  end

  // Load the offered notice whenever none is offered
  // Its fields are read only while notice_valid is set, so the allocator's late
  // send reaches the valid flag and not the enable of the whole head.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      notice_vc   <= '0;
      notice_port <= PORT_LOCAL;
      notice_head <= '0;
    end else if (notice_pick != '0 && !notice_valid) begin
      notice_vc   <= notice_context_vc;
      notice_port <= notice_xy;
      notice_head <= notice_next;
    end
  end

  // Drive the per-VC controls of every context, registered toward the datapath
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
      bind_load <= '0;
      bind_port <= '0;
      bind_vc <= '0;
      hold <= '0;
      release_held <= '0;
      rewind <= '0;
      sink_packet <= '0;
      for (int k = 0; k < NCTX; k++) begin
        if (bind_request[k]) begin
          bind_load[context_vc[k]] <= 1'b1;
          bind_port[context_vc[k]] <= context_bind_port[k];
          bind_vc[context_vc[k]]   <= context_bind_vc[k];
        end
        hold[context_vc[k]] <= hold_request[k];
        release_held[context_vc[k]] <= release_request[k];
        rewind[context_vc[k]] <= rewind_request[k];
        sink_packet[context_vc[k]] <= sink_request[k];
      end
    end
  end

endmodule
