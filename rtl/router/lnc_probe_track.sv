// Datapath monitors and timers of the probe unit

module lnc_probe_track #(
    parameter int unsigned NUM_VC = lnc_pkg::NUM_VC_DEFAULT,
    parameter int unsigned NUM_RVC = lnc_pkg::NUM_RVC_DEFAULT,
    localparam int unsigned NVC = lnc_pkg::NUM_CLASSES * (NUM_VC + NUM_RVC),
    localparam int unsigned NRV = lnc_pkg::NUM_CLASSES * NUM_RVC,
    localparam int unsigned NREC_IN = lnc_pkg::NUM_MESH_PORTS * NRV * lnc_probe_pkg::CIRCUIT_TAGS,
    localparam int unsigned NOVC = lnc_pkg::NUM_PORTS * NRV * lnc_probe_pkg::CIRCUIT_TAGS,
    localparam int unsigned DRAIN_W = $clog2(lnc_probe_pkg::DRAIN_CYCLES + 1),
    localparam int unsigned ABORT_W = $clog2(lnc_probe_pkg::ABORT_DELAY + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic fire,
    input logic [lnc_probe_pkg::REC_W-1:0] step_rec,
    input logic [lnc_probe_pkg::OVC_W-1:0] step_out,
    input logic step_switch,
    // Only the table write fields of a decision are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input lnc_probe_pkg::decision_t decision,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NREC_IN-1:0] rec_valid,
    input logic [NREC_IN-1:0] rec_drain,
    input logic [NREC_IN-1:0] rec_killed,
    input logic [NREC_IN-1:0] drained,
    input logic [NOVC-1:0] out_valid,
    input logic [NOVC-1:0] out_abort_due,

    // Datapath of every port
    input logic [lnc_pkg::NUM_PORTS-1:0][NVC-1:0] front_valid,
    // Only the tail bit of a flit kind is read.
    /* verilator lint_off UNUSEDSIGNAL */
    input lnc_pkg::flit_kind_e [lnc_pkg::NUM_PORTS-1:0][NVC-1:0] front_kind,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [lnc_pkg::NUM_PORTS-1:0] read_valid,
    input logic [lnc_pkg::NUM_PORTS-1:0][lnc_pkg::VC_W-1:0] read_vc,
    input logic [lnc_pkg::NUM_PORTS-1:0] st_valid,
    input logic [lnc_pkg::NUM_PORTS-1:0][lnc_pkg::VC_W-1:0] st_vc,
    input logic [lnc_pkg::NUM_PORTS-1:0] st_tail,

    // Progress of every record and output VC
    output logic [NREC_IN-1:0] tail_out,
    output logic [NOVC-1:0] tail_sent,
    output logic [NREC_IN-1:0][DRAIN_W-1:0] drain_timer,
    output logic [NOVC-1:0][ABORT_W-1:0] abort_timer,

    // Progress of the step's record and output VC as it is now
    output logic step_got,
    output logic step_tail_out,
    output logic step_flit_sent,

    // Binds and discards of circuit records
    output logic [lnc_pkg::NUM_PORTS-1:0][NVC-1:0] record_bind_load,
    output lnc_pkg::port_e [lnc_pkg::NUM_PORTS-1:0][NVC-1:0] record_bind_port,
    output logic [lnc_pkg::NUM_PORTS-1:0][NVC-1:0][lnc_pkg::VC_W-1:0] record_bind_vc,
    output logic [NREC_IN-1:0] record_discard,
    output logic [lnc_pkg::NUM_PORTS-1:0][NVC-1:0] discard_q
);
  import lnc_pkg::*;
  import lnc_probe_pkg::*;

  localparam int unsigned NREC_PAD = 1 << REC_W;

  logic [NREC_IN-1:0] got;
  logic [NOVC-1:0] flit_sent;
  localparam int unsigned NOVC_PAD = 1 << OVC_W;

  logic [NREC_PAD-1:0] got_pad;
  logic [NREC_PAD-1:0] tail_out_pad;
  logic [NOVC_PAD-1:0] flit_sent_pad;
  logic [NUM_PORTS-1:0][NVC-1:0] discard_next;

  // Read the monitors of the step from tables padded to its pointers
  always_comb begin
    got_pad = '0;
    tail_out_pad = '0;
    flit_sent_pad = '0;
    got_pad[NREC_IN-1:0] = got;
    tail_out_pad[NREC_IN-1:0] = tail_out;
    flit_sent_pad[NOVC-1:0] = flit_sent;
  end

  assign step_got = got_pad[step_rec];
  assign step_tail_out = tail_out_pad[step_rec];
  assign step_flit_sent = flit_sent_pad[step_out];

  // Count the delays of drains and ABORTs
  for (genvar r = 0; r < NREC_IN; r++) begin : g_drain
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        drain_timer[r] <= '0;
      end else if (fire && decision.rec_we && step_rec == REC_W'(r) && decision.rec_data.drain
                   && !rec_drain[r]) begin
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
                   && decision.mod_data.abort_due && !out_abort_due[e]) begin
        abort_timer[e] <= ABORT_W'(ABORT_DELAY);
      end else if (abort_timer[e] != '0) begin
        abort_timer[e] <= abort_timer[e] - 1'b1;
      end
    end
  end

  // Watch the flits of every record and output VC
  // A record or entry watches its VC only until its tail has passed, because
  // the VC may then carry the circuit of the other tag.
  for (genvar r = 0; r < NREC_IN; r++) begin : g_rec_monitor
    localparam int unsigned P = r / (NRV * CIRCUIT_TAGS) + 1;
    localparam int unsigned RV = (r / CIRCUIT_TAGS) % NRV;
    localparam logic [VC_W-1:0] VC = recovery_vc(1'(RV / NUM_RVC), RV % NUM_RVC, NUM_VC, NUM_RVC);
    logic front;
    logic tail_read;
    assign front = front_valid[P][VC];
    assign tail_read = read_valid[P] && read_vc[P] == VC && front_kind[P][VC][1];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        got[r] <= 1'b0;
        tail_out[r] <= 1'b0;
      end else if (fire && step_rec == REC_W'(r) && decision.init_rec) begin
        got[r] <= 1'b0;
        tail_out[r] <= 1'b0;
      end else if (rec_valid[r] && !tail_out[r]) begin
        got[r] <= got[r] || front;
        tail_out[r] <= tail_read;
      end
    end
  end

  for (genvar e = 0; e < NOVC; e++) begin : g_out_monitor
    localparam int unsigned Q = e / (NRV * CIRCUIT_TAGS);
    localparam int unsigned RV = (e / CIRCUIT_TAGS) % NRV;
    localparam logic [VC_W-1:0] VC = recovery_vc(1'(RV / NUM_RVC), RV % NUM_RVC, NUM_VC, NUM_RVC);
    logic granted;
    assign granted = st_valid[Q] && st_vc[Q] == VC;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        flit_sent[e] <= 1'b0;
        tail_sent[e] <= 1'b0;
      end else if (fire && decision.alloc_we && decision.alloc_index == OVC_W'(e)) begin
        flit_sent[e] <= 1'b0;
        tail_sent[e] <= 1'b0;
      end else if (out_valid[e] && !tail_sent[e]) begin
        flit_sent[e] <= flit_sent[e] || granted;
        tail_sent[e] <= granted && st_tail[Q];
      end
    end
  end

  // Register the binds and discards of circuit records
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_bind_load <= '0;
      record_bind_port <= '0;
      record_bind_vc   <= '0;
    end else begin
      record_bind_load <= '0;
      if (fire && decision.bind_valid && !step_switch) begin
        record_bind_load[decision.bind_in_port][decision.bind_in_vc] <= 1'b1;
        record_bind_port[decision.bind_in_port][decision.bind_in_vc] <= decision.bind_out_port;
        record_bind_vc[decision.bind_in_port][decision.bind_in_vc]   <= decision.bind_out_vc;
      end
    end
  end

  // Discard for a killed circuit until its tail, and for a drain until it is done
  // A probe step can end the drain and, at the destination, bind the VC at once.
  // The allocator registers the discard, so it must fall before that step.
  for (genvar r = 0; r < NREC_IN; r++) begin : g_discard
    assign record_discard[r] = (rec_valid[r] && rec_killed[r] && !tail_out[r])
        || (rec_drain[r] && !drained[r]);
  end

  always_comb begin
    discard_next = '0;
    for (int r = 0; r < NREC_IN; r++) begin
      discard_next[r/(NRV*CIRCUIT_TAGS)+1][
          recovery_vc(1'(((r/CIRCUIT_TAGS)%NRV)/NUM_RVC), ((r/CIRCUIT_TAGS)%NRV)%NUM_RVC, NUM_VC,
                      NUM_RVC)] |= record_discard[r];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      discard_q <= '0;
    end else begin
      discard_q <= discard_next;
    end
  end

endmodule
