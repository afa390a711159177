// Circuit message flags of the probe unit

module lnc_probe_flags #(
    parameter int unsigned NUM_VC = lnc_pkg::NUM_VC_DEFAULT,
    parameter int unsigned NUM_RVC = lnc_pkg::NUM_RVC_DEFAULT,
    localparam int unsigned NRV = lnc_pkg::NUM_CLASSES * NUM_RVC,
    localparam int unsigned NREC_IN = lnc_pkg::NUM_MESH_PORTS * NRV * lnc_probe_pkg::CIRCUIT_TAGS,
    localparam int unsigned NOVC = lnc_pkg::NUM_PORTS * NRV * lnc_probe_pkg::CIRCUIT_TAGS
) (
    input logic clk,
    input logic rst_n,

    // Arrivals of the cycle
    input logic [lnc_pkg::NUM_MESH_PORTS-1:0] rx_valid,
    input lnc_pkg::circ_msg_t [lnc_pkg::NUM_MESH_PORTS-1:0] rx_msg,
    input logic [lnc_pkg::NUM_MESH_PORTS-1:0] probe_valid,
    input logic [lnc_pkg::NUM_MESH_PORTS-1:0][lnc_pkg::VC_W-1:0] probe_vc,
    input lnc_pkg::head_t [lnc_pkg::NUM_MESH_PORTS-1:0] probe_head,

    // Pipeline step that takes flags
    input logic fire,
    input logic [lnc_probe_pkg::REC_W-1:0] step_rec,
    input logic [lnc_probe_pkg::OVC_W-1:0] step_out,
    input logic clear_arrival,
    input logic clear_abort,
    input logic consume_ack_step,
    input logic clear_term,

    // Flags of every input record
    output logic [NREC_IN-1:0] probe_arrive,
    output logic [NREC_IN-1:0] abort_arrive,
    output logic [NREC_IN-1:0] arrival_valid,
    output lnc_pkg::head_t [NREC_IN-1:0] arrival_head,
    output logic [NREC_IN-1:0] abort_flag,

    // Flags of every output VC entry
    output logic [NOVC-1:0] ack_arrive,
    output logic [NOVC-1:0] term_arrive,
    output logic [NOVC-1:0][lnc_probe_pkg::ACK_COUNT_W-1:0] ack_count,
    output logic [NOVC-1:0][2:0] ack_next_d,
    output logic [NOVC-1:0] term_valid,
    output lnc_pkg::circ_msg_t [NOVC-1:0] term_msg
);
  import lnc_pkg::*;
  import lnc_probe_pkg::*;

  localparam int unsigned RV_W = $clog2(NRV);

  // Decode a recovery VC number into its table index within a port
  function automatic logic [RV_W-1:0] rv_of(logic [VC_W-1:0] vc);
    logic mclass;
    logic [VC_W-1:0] offset;
    mclass = vc_class(vc, NUM_VC, NUM_RVC);
    offset = vc - (mclass ? VC_W'(NUM_VC + NUM_RVC) : '0) - VC_W'(NUM_VC);
    return RV_W'(mclass ? offset + VC_W'(NUM_RVC) : offset);
  endfunction

  // Tag of every arriving probe
  logic [NUM_MESH_PORTS-1:0] probe_tag;

  for (genvar m = 0; m < NUM_MESH_PORTS; m++) begin : g_probe_tag
    // Only the tag of a head is read here.
    /* verilator lint_off UNUSEDSIGNAL */
    probe_head_t head;
    /* verilator lint_on UNUSEDSIGNAL */
    assign head = probe_head_t'(probe_head[m]);
    assign probe_tag[m] = head.tag;
  end

  for (genvar r = 0; r < NREC_IN; r++) begin : g_rec_flags
    localparam int unsigned M = r / (NRV * CIRCUIT_TAGS);
    localparam int unsigned RV = (r / CIRCUIT_TAGS) % NRV;
    localparam logic TAG = 1'(r % CIRCUIT_TAGS);
    logic probe_here;
    logic abort_here;
    logic consumed;

    assign probe_here = probe_valid[M] && rv_of(
        probe_vc[M]
    ) == RV_W'(RV) && probe_tag[M] == TAG && vc_is_recovery(
        probe_vc[M], NUM_VC, NUM_RVC
    );
    assign abort_here = rx_valid[M] && rx_msg[M].op == CIRC_ABORT && rv_of(
        rx_msg[M].vc
    ) == RV_W'(RV) && rx_msg[M].tag == TAG;
    assign consumed = fire && step_rec == REC_W'(r);
    assign probe_arrive[r] = probe_here;
    assign abort_arrive[r] = abort_here;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        arrival_valid[r] <= 1'b0;
        abort_flag[r] <= 1'b0;
      end else begin
        arrival_valid[r] <= probe_here || (arrival_valid[r] && !(consumed && clear_arrival));
        abort_flag[r] <= abort_here || (abort_flag[r] && !(consumed && clear_abort));
      end
    end

    always_ff @(posedge clk) begin
      if (probe_here) arrival_head[r] <= probe_head[M];
    end
  end

  for (genvar e = 0; e < NOVC; e++) begin : g_out_flags
    localparam int unsigned Q = e / (NRV * CIRCUIT_TAGS);
    localparam int unsigned RV = (e / CIRCUIT_TAGS) % NRV;
    localparam logic TAG = 1'(e % CIRCUIT_TAGS);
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
      ) == RV_W'(RV) && rx_msg[Q-1].tag == TAG;
      assign term_here = rx_valid[Q-1] && rv_of(
          rx_msg[Q-1].vc
      ) == RV_W'(RV) && rx_msg[Q-1].tag == TAG && (rx_msg[Q-1].op == CIRC_COMPLETE || rx_msg[Q-1].op
                                                   == CIRC_NACK || rx_msg[Q-1].op == CIRC_KILL);
    end

    assign ack_arrive[e] = ack_here;
    assign term_arrive[e] = term_here;
    assign consume_ack = fire && step_out == OVC_W'(e) && consume_ack_step;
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
        end else if (fire && step_out == OVC_W'(e) && clear_term) begin
          term_valid[e] <= 1'b0;
        end
      end
    end
  end

endmodule
