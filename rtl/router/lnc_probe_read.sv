// Table read of probe pipeline stage 3

module lnc_probe_read #(
    parameter int unsigned NUM_VC = lnc_pkg::NUM_VC_DEFAULT,
    parameter int unsigned NUM_RVC = lnc_pkg::NUM_RVC_DEFAULT,
    localparam int unsigned NRV = lnc_pkg::NUM_CLASSES * NUM_RVC,
    localparam int unsigned NREC_IN = lnc_pkg::NUM_MESH_PORTS * NRV,
    localparam int unsigned NSW = lnc_pkg::NUM_PORTS * lnc_pkg::NUM_CLASSES * NUM_VC,
    localparam int unsigned NREC = NREC_IN + NSW,
    localparam int unsigned NOVC = lnc_pkg::NUM_PORTS * NRV
) (
    input logic [lnc_probe_pkg::REC_W-1:0] rec_index,
    input logic [lnc_probe_pkg::OVC_W-1:0] out_index,

    // Tables
    input lnc_probe_pkg::rec_t [NREC-1:0] rec,
    input logic [NREC-1:0][2:0] rec_port,
    input logic [NREC-1:0] rec_class,
    input logic [NREC-1:0][lnc_pkg::VC_W-1:0] rec_vc,
    input lnc_pkg::head_t [NREC_IN-1:0] arrival_head,
    input lnc_pkg::head_t [NSW-1:0] switch_head,
    input logic [NSW-1:0][lnc_pkg::LAUNCH_SEQ_W-1:0] switch_seq,
    input logic [NSW-1:0] switch_hold,
    input logic [NOVC-1:0][2:0] out_port,
    input logic [NOVC-1:0][lnc_pkg::VC_W-1:0] out_vc,
    input logic [NOVC-1:0][2:0] ack_next_d,
    input lnc_pkg::circ_msg_t [NOVC-1:0] term_msg,

    // Entries of the step
    output lnc_probe_pkg::rec_t rec_read,
    output logic [2:0] rec_port_read,
    output logic rec_class_read,
    output logic [lnc_pkg::VC_W-1:0] rec_vc_read,
    output lnc_pkg::head_t arrival_read,
    output lnc_pkg::head_t context_head,
    output logic [lnc_pkg::LAUNCH_SEQ_W-1:0] context_seq,
    output logic context_hold,
    output logic [2:0] out_port_read,
    output logic [lnc_pkg::VC_W-1:0] out_vc_read,
    output logic [2:0] ack_d_read,
    output lnc_pkg::circ_msg_t term_read
);
  import lnc_pkg::*;
  import lnc_probe_pkg::*;

  // Pad every table to the full range of its pointer, so no read passes its end
  localparam int unsigned NREC_PAD = 1 << REC_W;
  localparam int unsigned NOVC_PAD = 1 << OVC_W;

  rec_t [NREC_PAD-1:0] rec_pad;
  logic [NREC_PAD-1:0][2:0] rec_port_pad;
  logic [NREC_PAD-1:0] rec_class_pad;
  logic [NREC_PAD-1:0][VC_W-1:0] rec_vc_pad;
  head_t [NREC_PAD-1:0] arrival_pad;
  head_t [NREC_PAD-1:0] switch_head_pad;
  logic [NREC_PAD-1:0][LAUNCH_SEQ_W-1:0] switch_seq_pad;
  logic [NREC_PAD-1:0] switch_hold_pad;
  logic [NOVC_PAD-1:0][2:0] out_port_pad;
  logic [NOVC_PAD-1:0][VC_W-1:0] out_vc_pad;
  logic [NOVC_PAD-1:0][2:0] ack_next_d_pad;
  circ_msg_t [NOVC_PAD-1:0] term_msg_pad;

  // Place switch records at their record index
  always_comb begin
    rec_pad = '0;
    rec_port_pad = '0;
    rec_class_pad = '0;
    rec_vc_pad = '0;
    arrival_pad = '0;
    switch_head_pad = '0;
    switch_seq_pad = '0;
    switch_hold_pad = '0;
    for (int r = 0; r < NREC; r++) begin
      rec_pad[r] = rec[r];
      rec_port_pad[r] = rec_port[r];
      rec_class_pad[r] = rec_class[r];
      rec_vc_pad[r] = rec_vc[r];
    end
    for (int r = 0; r < NREC_IN; r++) begin
      arrival_pad[r] = arrival_head[r];
    end
    for (int c = 0; c < NSW; c++) begin
      switch_head_pad[NREC_IN+c] = switch_head[c];
      switch_seq_pad[NREC_IN+c]  = switch_seq[c];
      switch_hold_pad[NREC_IN+c] = switch_hold[c];
    end
  end

  always_comb begin
    out_port_pad = '0;
    out_vc_pad = '0;
    ack_next_d_pad = '0;
    term_msg_pad = '0;
    for (int e = 0; e < NOVC; e++) begin
      out_port_pad[e] = out_port[e];
      out_vc_pad[e] = out_vc[e];
      ack_next_d_pad[e] = ack_next_d[e];
      term_msg_pad[e] = term_msg[e];
    end
  end

  assign rec_read = rec_pad[rec_index];
  assign rec_port_read = rec_port_pad[rec_index];
  assign rec_class_read = rec_class_pad[rec_index];
  assign rec_vc_read = rec_vc_pad[rec_index];
  assign arrival_read = arrival_pad[rec_index];
  assign context_head = switch_head_pad[rec_index];
  assign context_seq = switch_seq_pad[rec_index];
  assign context_hold = switch_hold_pad[rec_index];
  assign out_port_read = out_port_pad[out_index];
  assign out_vc_read = out_vc_pad[out_index];
  assign ack_d_read = ack_next_d_pad[out_index];
  assign term_read = term_msg_pad[out_index];

endmodule
