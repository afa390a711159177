// Five-port mesh router

module lnc_router #(
    parameter int unsigned FLIT_W = lnc_pkg::FLIT_W_DEFAULT,
    parameter int unsigned NUM_VC = lnc_pkg::NUM_VC_DEFAULT,
    parameter int unsigned NUM_RVC = lnc_pkg::NUM_RVC_DEFAULT,
    parameter int unsigned VC_DEPTH = lnc_pkg::VC_DEPTH_DEFAULT,
    parameter int unsigned RVC_DEPTH = lnc_pkg::RVC_DEPTH_DEFAULT,
    parameter int unsigned MESH_X = lnc_pkg::MESH_DIM_MAX,
    parameter int unsigned MESH_Y = lnc_pkg::MESH_DIM_MAX,
    localparam int unsigned LINK_W = lnc_pkg::link_word_w(FLIT_W),
    localparam int unsigned NVC = lnc_pkg::NUM_CLASSES * (NUM_VC + NUM_RVC)
) (
    input logic clk,
    input logic rst_n,
    input lnc_pkg::coord_t tile,
    input lnc_pkg::mesh_cfg_t cfg,
    input logic fuse_tile_dead,
    input logic [3:0] fuse_link_dead,
    input logic [3:0] fuse_neighbor_dead,
    input logic [3:0][3:0] fuse_neighbor_link_dead,
    input logic [3:0] soft_link_dead,
    output lnc_pkg::fault_map_t fault_map,
    output logic router_dead,
    output lnc_pkg::router_events_t events,
    output logic [3:0] link_dead,
    output logic [lnc_pkg::NUM_PORTS-1:0][2:0] slot_spares_free,
    output logic [lnc_pkg::NUM_PORTS-1:0][7:0] slot_retired,
    output logic [lnc_pkg::NUM_PORTS-1:0] slot_port_failed,
    output logic [lnc_pkg::NUM_PORTS-1:0][NVC-1:0][lnc_pkg::DEPTH_W-1:0] vc_depths,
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

  localparam int unsigned WORD_W = slot_word_w(FLIT_W);

  // Flits at each stage, indexed by router port
  lnc_flit_if #(.FLIT_W(FLIT_W)) arrival[NUM_PORTS] ();
  lnc_flit_if #(.FLIT_W(FLIT_W)) routed[NUM_PORTS] ();
  lnc_flit_if #(.FLIT_W(FLIT_W)) read_out[NUM_PORTS] ();
  lnc_flit_if #(.FLIT_W(FLIT_W)) switched[NUM_PORTS] ();
  lnc_flit_if #(.FLIT_W(FLIT_W)) departure[NUM_PORTS] ();

  // Credits toward the upstream sender and from the downstream receiver
  lnc_credit_if upstream_credit[NUM_PORTS] ();
  lnc_credit_if downstream_credit[NUM_PORTS] ();
  lnc_credit_if recall_answer[NUM_PORTS] ();

  // Allocation state and circuit control
  lnc_ivc_if #(.NVC(NVC)) ivc[NUM_PORTS] ();
  lnc_ovc_if #(.NVC(NVC)) ovc[NUM_PORTS] ();
  lnc_probe_in_if #(.NVC(NVC)) pin[NUM_PORTS] ();
  lnc_probe_out_if #(.NVC(NVC)) pout[NUM_PORTS] ();

  // Link side channels
  lnc_circ_if tx_circ[NUM_MESH_PORTS] ();
  lnc_circ_if rx_circ[NUM_MESH_PORTS] ();
  lnc_circ_if tx_fstate[NUM_MESH_PORTS] ();
  lnc_circ_if rx_fstate[NUM_MESH_PORTS] ();
  lnc_circ_if tx_probe[NUM_MESH_PORTS] ();
  lnc_circ_if rx_probe[NUM_MESH_PORTS] ();
  lnc_link_ctl_if link_ctl[NUM_MESH_PORTS] ();
  lnc_fault_if faults ();

  port_e [NUM_PORTS-1:0] route_port;
  logic [NUM_PORTS-1:0] route_switch;
  logic [NUM_PORTS-1:0] corrected;
  logic [NUM_PORTS-1:0] poisoned;
  logic [NUM_PORTS-1:0] port_failed;
  logic [NUM_PORTS-1:0] port_failed_q;
  logic [NUM_PORTS-1:0] retired;
  logic [NUM_PORTS-1:0] port_dead;
  logic [NUM_PORTS-1:0] input_dead;
  logic [NUM_PORTS-1:0] output_link_dead;
  logic [NUM_PORTS-1:0][NVC-1:0] vc_room;
  logic [NUM_PORTS-1:0][NVC-1:0] vc_credit;
  logic [NUM_PORTS-1:0][NVC-1:0] tail_room;
  logic [NUM_PORTS-1:0][NVC-1:0] hold;
  logic [NUM_PORTS-1:0] probe_send;
  logic [NUM_PORTS-1:0][AGE_W-1:0] read_age;
  logic [NUM_PORTS-1:0][NVC-1:0] va_vc_hot;
  logic [NUM_PORTS-1:0][NVC-1:0] st_vc_hot;
  logic [NUM_MESH_PORTS-1:0] link_ready;
  logic [NUM_MESH_PORTS-1:0] crc_error;
  logic [NUM_MESH_PORTS-1:0] replay;
  logic [NUM_MESH_PORTS-1:0] force_dead;
  logic [NUM_MESH_PORTS-1:0] force_late;
  logic [NUM_MESH_PORTS-1:0] link_died;
  probe_events_t probe_events;
  logic [SLICE_W-1:0] slice_cycle;
  stamp_window_t stamp_window;

  // Keep the last slice numbers of the mesh time
  // Every router and NI counts from the release of the mesh reset, so all
  // agree on the slice. Entry i is the current slice minus i.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slice_cycle <= '0;
      for (int i = 0; i < STAMP_LIFE; i++) begin
        stamp_window[i] <= stamp_t'(-i);
      end
    end else begin
      slice_cycle <= slice_cycle + 1'b1;
      if (slice_cycle == '1) begin
        stamp_window[0] <= stamp_window[0] + 1'b1;
        for (int i = 1; i < STAMP_LIFE; i++) begin
          stamp_window[i] <= stamp_window[i-1];
        end
      end
    end
  end

  // Keep the fault state
  lnc_fmgr #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y)
  ) u_fmgr (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .tile                   (tile),
      .fuse_tile_dead         (fuse_tile_dead),
      .fuse_link_dead         (fuse_link_dead),
      .fuse_neighbor_dead     (fuse_neighbor_dead),
      .fuse_neighbor_link_dead(fuse_neighbor_link_dead),
      .soft_link_dead         (soft_link_dead),
      .link_dead              (link_dead),
      .port_failed            (port_failed),
      .force_dead             (force_dead),
      .rx_fstate              (rx_fstate),
      .tx_fstate              (tx_fstate),
      .faults                 (faults),
      .router_dead            (router_dead),
      .link_died              (link_died)
  );

  assign fault_map = faults.map;

  // Force a link dead one cycle after the fault map shows it
  // A flit granted in the cycle before the map shows the death reaches the
  // link two cycles later, so the link must still send it. Grants stop once
  // the map shows the death, so every flit read for the port either leaves
  // or was never read. The register follows force_dead in reset too, so a
  // fused link is dead from the first cycle after reset.
  always_ff @(posedge clk) begin
    force_late <= force_dead;
  end

  // Mark output ports that are dead now
  // The allocator also takes the link's own dead flag, which comes one cycle
  // ahead of the fault map, so it reads no flit for a link that has stopped.
  assign port_dead[PORT_LOCAL] = 1'b0;
  assign input_dead[PORT_LOCAL] = 1'b0;
  assign output_link_dead[PORT_LOCAL] = 1'b0;

  for (genvar m = 0; m < NUM_MESH_PORTS; m++) begin : g_port_dead
    assign port_dead[m+1]  = faults.map.own_dead[m] || faults.map.neighbor_router_dead[m]
        || link_dead[m];
    assign input_dead[m+1] = link_dead[m];

    // Tell the allocator which flits reach a link that has stopped
    assign output_link_dead[m+1] = link_dead[m];
  end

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

    // Split received messages between the fault manager and the probe unit
    assign rx_fstate[m].msg = rx_circ[m].msg.op == CIRC_FSTATE ? rx_circ[m].msg : '0;
    assign rx_probe[m].msg  = rx_circ[m].msg.op == CIRC_FSTATE ? '0 : rx_circ[m].msg;
    assign rx_circ[m].ready = rx_fstate[m].ready && rx_probe[m].ready;

    lnc_circ_mux u_circ_mux (
        .fstate(tx_fstate[m]),
        .probe (tx_probe[m]),
        .link  (tx_circ[m])
    );

    assign link_ctl[m].force_dead = force_late[m];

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
        .tx_answer(recall_answer[P]),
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

  // Route, buffer and test every input port
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_input
    localparam bit LOCAL = p == PORT_LOCAL;

    lnc_bist_if #(
        .SLOT_AW(slot_addr_w(NUM_VC, NUM_RVC, VC_DEPTH, RVC_DEPTH, LOCAL)),
        .WORD_W (WORD_W),
        .NVC    (NVC),
        .SIDE_W (SIDE_W)
    ) bist ();

    // Close cut packets only into entries whose credit has left
    assign tail_room[p] = vc_room[p] & vc_credit[p];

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
        .route_switch(route_switch[p]),
        .circuit     (pin[p]),
        .vc_room     (tail_room[p]),
        .link_dead   (input_dead[p])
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
        .read_keep      (ivc[p].read_keep),
        .keep_settle    (ivc[p].keep_settle),
        .keep_recall    (ivc[p].keep_recall),
        .out            (read_out[p]),
        .credit         (upstream_credit[p]),
        .answer         (downstream_credit[p]),
        .bist           (bist),
        .circuit        (pin[p]),
        .vc_room        (vc_room[p]),
        .vc_credit      (vc_credit[p]),
        .event_corrected(corrected[p]),
        .event_poisoned (poisoned[p]),
        .port_failed    (port_failed[p])
    );

    lnc_bist #(
        .FLIT_W   (FLIT_W),
        .NUM_VC   (NUM_VC),
        .NUM_RVC  (NUM_RVC),
        .VC_DEPTH (VC_DEPTH),
        .RVC_DEPTH(RVC_DEPTH),
        .LOCAL    (LOCAL)
    ) u_bist (
        .clk          (clk),
        .rst_n        (rst_n),
        .cfg          (cfg),
        .bist         (bist),
        .event_retired(retired[p])
    );

    // Report the pool status
    assign slot_spares_free[p] = 3'(bist.spares_free);
    assign slot_retired[p] = 8'(bist.retired);
    assign slot_port_failed[p] = bist.port_failed;
    assign vc_depths[p] = bist.depths;
    assign hold[p] = pin[p].hold;

    // Tap the read flit for peeks and notices
    // The notice head is registered in every cycle and used in the cycle after
    // notice_sent, so it is the head of the grant cycle even when the probe
    // unit changes it next, and the late grant drives no enable.
    logic  peek_q;
    logic  notice_q;
    head_t notice_head_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        peek_q <= 1'b0;
        notice_q <= 1'b0;
        notice_head_q <= '0;
      end else begin
        peek_q <= pin[p].peek_grant;
        notice_q <= pin[p].notice_sent;
        notice_head_q <= pin[p].notice_head;
      end
    end

    // Add the waiting time of a head that leaves to its age
    head_t read_head;
    head_t notice_out;
    logic  expired;

    always_comb begin
      read_head = head_t'(read_out[p].data[HEAD_W-1:0]);
      read_head.age = age_add(read_head.age, read_age[p]);
    end

    // Poison a memory build head whose stamp has left the window
    // The NI that ejects it sinks it without an answer, and a switching head
    // that shows poisoned on its peek is sunk here.
    assign expired = read_out[p].sb.kind[0] && is_axi_msg(read_head.msg)
        && !stamp_fresh(head_stamp(read_head), stamp_window);

    assign pin[p].peek_head_valid = peek_q;
    assign pin[p].peek_head = head_t'(read_out[p].data[HEAD_W-1:0]);
    assign pin[p].peek_poison = read_out[p].sb.poison || expired;

    // Keep the request's stamp in its notice
    assign notice_out = with_stamp(notice_head_q, head_stamp(read_head));

    always_comb begin
      switched[p].valid = read_out[p].valid;
      switched[p].sb = read_out[p].sb;
      switched[p].data = read_out[p].data;
      if (read_out[p].sb.kind[0]) begin
        switched[p].data[HEAD_W-1:0] = HEAD_W'(read_head);
        switched[p].sb.poison = read_out[p].sb.poison || expired;
      end
      if (notice_q) begin
        switched[p].sb.kind = FLIT_SINGLE;
        switched[p].sb.poison = expired;
        switched[p].data = FLIT_W'(notice_out);
      end
    end
  end

  // Set up circuits
  lnc_probe #(
      .NUM_VC   (NUM_VC),
      .NUM_RVC  (NUM_RVC),
      .VC_DEPTH (VC_DEPTH),
      .RVC_DEPTH(RVC_DEPTH)
  ) u_probe (
      .clk    (clk),
      .rst_n  (rst_n),
      .tile   (tile),
      .cfg    (cfg),
      .faults (faults),
      .rx_circ(rx_probe),
      .tx_circ(tx_probe),
      .pin    (pin),
      .pout   (pout),
      .ivc    (ivc),
      .ovc    (ovc),
      .events (probe_events)
  );

  // Allocate VCs and the switch
  for (genvar q = 0; q < NUM_PORTS; q++) begin : g_probe_send
    assign probe_send[q] = pout[q].send_valid;
  end

  lnc_alloc #(
      .NUM_VC (NUM_VC),
      .NUM_RVC(NUM_RVC)
  ) u_alloc (
      .clk       (clk),
      .rst_n     (rst_n),
      .ivc       (ivc),
      .ovc       (ovc),
      .circuit   (pin),
      .hold      (hold),
      .port_dead (port_dead),
      .link_dead (output_link_dead),
      .probe_send(probe_send),
      .read_age  (read_age),
      .va_vc_hot (va_vc_hot),
      .st_vc_hot (st_vc_hot)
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
      .in        (switched),
      .ovc       (ovc),
      .va_vc_hot (va_vc_hot),
      .st_vc_hot (st_vc_hot),
      .credit    (downstream_credit),
      .answer    (recall_answer),
      .link_ready(link_ready),
      .out       (departure),
      .circuit   (pout)
  );

  // Register events as single-cycle pulses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port_failed_q <= '0;
      events <= '0;
    end else begin
      port_failed_q <= port_failed;
      events.probe <= probe_events;
      events.crc_error <= crc_error;
      events.replay <= replay;
      events.link_died <= link_died;
      events.corrected <= corrected;
      events.poisoned <= poisoned;
      events.port_failed <= port_failed & ~port_failed_q;
      events.slot_retired <= retired;
    end
  end

endmodule
