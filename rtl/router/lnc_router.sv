// Five-port mesh router

module lnc_router #(
    parameter int unsigned FLIT_W = lnc_pkg::FLIT_W_DEFAULT,
    parameter int unsigned NUM_VC = lnc_pkg::NUM_VC_DEFAULT,
    parameter int unsigned NUM_RVC = lnc_pkg::NUM_RVC_DEFAULT,
    parameter int unsigned VC_DEPTH = lnc_pkg::VC_DEPTH_DEFAULT,
    parameter int unsigned RVC_DEPTH = lnc_pkg::RVC_DEPTH_DEFAULT,
    localparam int unsigned LINK_W = lnc_pkg::link_word_w(FLIT_W)
) (
    input logic clk,
    input logic rst_n,
    input lnc_pkg::coord_t tile,
    input lnc_pkg::mesh_cfg_t cfg,
    input lnc_pkg::fault_map_t fault_map,
    output lnc_pkg::router_events_t events,
    output logic [3:0] link_dead,
    input logic [3:0] link_rx_valid,
    input logic [3:0][LINK_W-1:0] link_rx_word,
    output logic [3:0] link_tx_valid,
    output logic [3:0][LINK_W-1:0] link_tx_word,
    lnc_flit_if.rx inject,
    lnc_credit_if.tx inject_credit,
    lnc_flit_if.tx eject,
    lnc_credit_if.rx eject_credit
);
  import lnc_pkg::*;
  import lnc_ibuf_pkg::*;

  localparam int unsigned NVC = NUM_CLASSES * (NUM_VC + NUM_RVC);
  localparam int unsigned WORD_W = slot_word_w(FLIT_W);

  // Flits at each stage, indexed by router port
  lnc_flit_if #(.FLIT_W(FLIT_W)) arrival[NUM_PORTS] ();
  lnc_flit_if #(.FLIT_W(FLIT_W)) routed[NUM_PORTS] ();
  lnc_flit_if #(.FLIT_W(FLIT_W)) read_out[NUM_PORTS] ();
  lnc_flit_if #(.FLIT_W(FLIT_W)) departure[NUM_PORTS] ();

  // Credits toward the upstream sender and from the downstream receiver
  lnc_credit_if upstream_credit[NUM_PORTS] ();
  lnc_credit_if downstream_credit[NUM_PORTS] ();

  // Allocation state
  lnc_ivc_if #(.NVC(NVC)) ivc[NUM_PORTS] ();
  lnc_ovc_if #(.NVC(NVC)) ovc[NUM_PORTS] ();

  // Link side channels
  lnc_circ_if tx_circ[NUM_MESH_PORTS] ();
  lnc_circ_if rx_circ[NUM_MESH_PORTS] ();
  lnc_link_ctl_if link_ctl[NUM_MESH_PORTS] ();
  lnc_fault_if faults ();

  port_e [NUM_PORTS-1:0] route_port;
  logic [NUM_PORTS-1:0] route_switch;
  logic [NUM_PORTS-1:0] corrected;
  logic [NUM_PORTS-1:0] poisoned;
  logic [NUM_PORTS-1:0] port_failed;
  logic [NUM_PORTS-1:0] port_failed_q;
  logic [NUM_MESH_PORTS-1:0] link_ready;
  logic [NUM_MESH_PORTS-1:0] crc_error;
  logic [NUM_MESH_PORTS-1:0] replay;
  logic [NUM_MESH_PORTS-1:0] dead_q;
  fault_map_t fault_map_q;

  // Distribute the fault map
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fault_map_q <= '0;
    end else begin
      fault_map_q <= fault_map;
    end
  end

  assign faults.map = fault_map;
  assign faults.changed = fault_map != fault_map_q;

  // Connect the local port to the network interface
  assign arrival[PORT_LOCAL].valid = inject.valid;
  assign arrival[PORT_LOCAL].sb = inject.sb;
  assign arrival[PORT_LOCAL].data = inject.data;
  assign inject_credit.msg = upstream_credit[PORT_LOCAL].msg;
  assign eject.valid = departure[PORT_LOCAL].valid;
  assign eject.sb = departure[PORT_LOCAL].sb;
  assign eject.data = departure[PORT_LOCAL].data;
  assign downstream_credit[PORT_LOCAL].msg = eject_credit.msg;

  // Link layer of every mesh port
  for (genvar m = 0; m < NUM_MESH_PORTS; m++) begin : g_link
    localparam int P = m + 1;

    // Circuit messages wait for the probe unit
    assign tx_circ[m].msg = '{op: CIRC_NONE, default: '0};
    assign rx_circ[m].ready = 1'b1;
    assign link_ctl[m].force_dead = port_failed[P];

    lnc_link #(
        .FLIT_W(FLIT_W),
        .NVC   (NVC)
    ) u_link (
        .clk      (clk),
        .rst_n    (rst_n),
        .cfg      (cfg),
        .tx_valid (link_tx_valid[m]),
        .tx_word  (link_tx_word[m]),
        .rx_valid (link_rx_valid[m]),
        .rx_word  (link_rx_word[m]),
        .tx_flit  (departure[P]),
        .tx_credit(upstream_credit[P]),
        .tx_circ  (tx_circ[m]),
        .rx_flit  (arrival[P]),
        .rx_credit(downstream_credit[P]),
        .rx_circ  (rx_circ[m]),
        .ctl      (link_ctl[m])
    );

    assign link_ready[m] = link_ctl[m].tx_ready;
    assign crc_error[m] = link_ctl[m].crc_error;
    assign replay[m] = link_ctl[m].replay;
    assign link_dead[m] = link_ctl[m].dead;
  end

  // Route and buffer every input port
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_input
    localparam bit LOCAL = p == PORT_LOCAL;

    lnc_bist_if #(
        .SLOT_AW(slot_addr_w(NUM_VC, NUM_RVC, VC_DEPTH, RVC_DEPTH, LOCAL)),
        .WORD_W (WORD_W)
    ) bist ();

    // Hold the test port idle until the test engine is placed
    assign bist.access_valid = 1'b0;
    assign bist.access_write = 1'b0;
    assign bist.access_slot = '0;
    assign bist.access_wdata = '0;
    assign bist.take_valid = 1'b0;
    assign bist.take_slot = '0;
    assign bist.return_valid = 1'b0;
    assign bist.return_slot = '0;
    assign bist.retire_valid = 1'b0;
    assign bist.retire_slot = '0;
    assign bist.check_vc = '0;

    lnc_route #(
        .FLIT_W (FLIT_W),
        .NUM_VC (NUM_VC),
        .NUM_RVC(NUM_RVC)
    ) u_route (
        .clk         (clk),
        .rst_n       (rst_n),
        .tile        (tile),
        .faults      (faults),
        .in          (arrival[p]),
        .out         (routed[p]),
        .route_port  (route_port[p]),
        .route_switch(route_switch[p])
    );

    lnc_ibuf #(
        .FLIT_W   (FLIT_W),
        .NUM_VC   (NUM_VC),
        .NUM_RVC  (NUM_RVC),
        .VC_DEPTH (VC_DEPTH),
        .RVC_DEPTH(RVC_DEPTH),
        .LOCAL    (LOCAL)
    ) u_ibuf (
        .clk            (clk),
        .rst_n          (rst_n),
        .in             (routed[p]),
        .in_route_port  (route_port[p]),
        .in_route_switch(route_switch[p]),
        .ivc            (ivc[p]),
        .out            (read_out[p]),
        .credit         (upstream_credit[p]),
        .bist           (bist),
        .event_corrected(corrected[p]),
        .event_poisoned (poisoned[p]),
        .port_failed    (port_failed[p])
    );
  end

  // Allocate VCs and the switch
  lnc_alloc #(
      .NUM_VC (NUM_VC),
      .NUM_RVC(NUM_RVC)
  ) u_alloc (
      .clk  (clk),
      .rst_n(rst_n),
      .ivc  (ivc),
      .ovc  (ovc)
  );

  // Cross the switch
  lnc_xbar #(
      .FLIT_W   (FLIT_W),
      .NUM_VC   (NUM_VC),
      .NUM_RVC  (NUM_RVC),
      .VC_DEPTH (VC_DEPTH),
      .RVC_DEPTH(RVC_DEPTH)
  ) u_xbar (
      .clk       (clk),
      .rst_n     (rst_n),
      .in        (read_out),
      .ovc       (ovc),
      .credit    (downstream_credit),
      .link_ready(link_ready),
      .out       (departure)
  );

  // Register events as single-cycle pulses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dead_q <= '0;
      port_failed_q <= '0;
      events <= '0;
    end else begin
      dead_q <= link_dead;
      port_failed_q <= port_failed;
      events.crc_error <= crc_error;
      events.replay <= replay;
      events.link_died <= link_dead & ~dead_q;
      events.corrected <= corrected;
      events.poisoned <= poisoned;
      events.port_failed <= port_failed & ~port_failed_q;
    end
  end

endmodule
