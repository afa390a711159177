// Allocator grant proof harness

module lnc_alloc_formal
  import lnc_pkg::*;
#(
    parameter int unsigned NUM_VC = 1,
    parameter int unsigned NUM_RVC = 1,
    localparam int unsigned NVC = NUM_CLASSES * (NUM_VC + NUM_RVC),
    localparam int unsigned GROUPS = 4
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input logic       [NUM_PORTS-1:0][ NVC-1:0]           front_valid,
    input flit_kind_e [NUM_PORTS-1:0][ NVC-1:0]           front_kind,
    input port_e      [NUM_PORTS-1:0][ NVC-1:0]           front_port,
    input logic       [NUM_PORTS-1:0][ NVC-1:0][     1:0] front_prio,
    input logic       [NUM_PORTS-1:0][ NVC-1:0]           front_switch,
    input logic       [NUM_PORTS-1:0][ NVC-1:0]           vc_free,
    input logic       [NUM_PORTS-1:0][ NVC-1:0]           credit_ok,
    input logic       [NUM_PORTS-1:0]                     port_ready,
    input logic       [NUM_PORTS-1:0]                     peek_valid,
    input logic       [NUM_PORTS-1:0][VC_W-1:0]           peek_vc,
    input logic       [NUM_PORTS-1:0][ NVC-1:0]           bind_load,
    input port_e      [NUM_PORTS-1:0][ NVC-1:0]           bind_port,
    input logic       [NUM_PORTS-1:0][ NVC-1:0][VC_W-1:0] bind_vc,
    input logic       [NUM_PORTS-1:0][ NVC-1:0]           rewind,
    input logic       [NUM_PORTS-1:0][ NVC-1:0]           sink_packet,
    input logic       [NUM_PORTS-1:0][ NVC-1:0]           discard,
    input logic       [NUM_PORTS-1:0]                     notice_valid,
    input logic       [NUM_PORTS-1:0][VC_W-1:0]           notice_vc,
    input port_e      [NUM_PORTS-1:0]                     notice_port,
    input logic       [NUM_PORTS-1:0][ NVC-1:0]           hold,
    input logic       [NUM_PORTS-1:0]                     port_dead,
    input logic       [NUM_PORTS-1:0]                     probe_send
);

  lnc_ivc_if #(.NVC(NVC)) ivc[NUM_PORTS] ();
  lnc_ovc_if #(.NVC(NVC)) ovc[NUM_PORTS] ();
  lnc_probe_in_if #(.NVC(NVC)) circuit[NUM_PORTS] ();

  logic started;

  // Start from reset
  initial started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Drive the ports with free values
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign ivc[p].front_valid = front_valid[p];
    assign ivc[p].front_kind = front_kind[p];
    assign ivc[p].front_port = front_port[p];
    assign ivc[p].front_prio = front_prio[p];
    assign ivc[p].front_switch = front_switch[p];
    assign ovc[p].vc_free = vc_free[p];
    assign ovc[p].credit_ok = credit_ok[p];
    assign ovc[p].port_ready = port_ready[p];
    assign circuit[p].peek_valid = peek_valid[p];
    assign circuit[p].peek_vc = peek_vc[p];
    assign circuit[p].bind_load = bind_load[p];
    assign circuit[p].bind_port = bind_port[p];
    assign circuit[p].bind_vc = bind_vc[p];
    assign circuit[p].rewind = rewind[p];
    assign circuit[p].sink_packet = sink_packet[p];
    assign circuit[p].discard = discard[p];
    assign circuit[p].notice_valid = notice_valid[p];
    assign circuit[p].notice_vc = notice_vc[p];
    assign circuit[p].notice_port = notice_port[p];
  end

  lnc_alloc #(
      .NUM_VC (NUM_VC),
      .NUM_RVC(NUM_RVC)
  ) u_alloc (
      .clk       (clk),
      .rst_n     (rst_n),
      .ivc       (ivc),
      .ovc       (ovc),
      .circuit   (circuit),
      .hold      (hold),
      .port_dead (port_dead),
      .probe_send(probe_send),
      .read_age  (),
      .va_vc_hot (),
      .st_vc_hot ()
  );

  // Grants by output and by input
  logic [NUM_PORTS-1:0][NUM_PORTS*GROUPS-1:0] va_at;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] st_at;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] st_by;

  always_comb begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      va_at[o] = u_alloc.va_grant_at[o];
      st_at[o] = u_alloc.st_grant_at[o];
      for (int i = 0; i < NUM_PORTS; i++) begin
        st_by[i][o] = u_alloc.st_grant_at[o][i];
      end
    end
    if (started && rst_n) begin
      for (int o = 0; o < NUM_PORTS; o++) begin
        assert ((va_at[o] & (va_at[o] - 1'b1)) == '0);
        assert ((st_at[o] & (st_at[o] - 1'b1)) == '0);
      end
      for (int i = 0; i < NUM_PORTS; i++) begin
        assert ((st_by[i] & (st_by[i] - 1'b1)) == '0);
        assert (u_alloc.sa_granted[i] == (st_by[i] != '0));
      end
    end
  end

  // Inductive strengthening
  // Every VC holds at most one output port, so each input requests one.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_in
    for (genvar v = 0; v < NVC; v++) begin : g_vc
      always_comb begin
        if (started && rst_n) begin
          assert ((u_alloc.g_in[p].u_in.out_port_hot[v]
              & (u_alloc.g_in[p].u_in.out_port_hot[v] - 1'b1)) == '0);
        end
      end
    end

    always_comb begin
      if (started && rst_n) begin
        assert ((u_alloc.g_in[p].u_in.notice_hot_q
            & (u_alloc.g_in[p].u_in.notice_hot_q - 1'b1)) == '0);
      end
    end
  end

endmodule
