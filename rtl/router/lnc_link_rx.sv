// Link receiver

module lnc_link_rx #(
    parameter  int unsigned FLIT_W = lnc_pkg::FLIT_W_DEFAULT,
    localparam int unsigned LINK_W = lnc_pkg::link_word_w(FLIT_W)
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 dead,
    input  logic                                 rx_valid,
    input  logic            [        LINK_W-1:0] rx_word,
           lnc_flit_if.tx                        rx_flit,
           lnc_credit_if.tx                      rx_credit,
           lnc_circ_if.tx                        rx_circ,
    input  logic                                 word_sent,
    output logic                                 own_ack_valid,
    output logic            [lnc_pkg::SEQ_W-1:0] own_ack,
    output logic                                 ack_due,
    output logic                                 replay_due,
    output logic                                 far_ack_valid,
    output logic            [lnc_pkg::SEQ_W-1:0] far_ack,
    output logic                                 far_replay_req,
    output logic                                 good_word,
    output logic                                 crc_error,
    output logic                                 accepted,
    output logic            [lnc_pkg::SEQ_W-1:0] accepted_seq
);
  import lnc_pkg::*;

  typedef struct packed {
    link_ctl_t         ctl;
    logic [FLIT_W-1:0] payload;
    logic [CRC_W-1:0]  crc;
  } word_t;

  logic word_valid;
  word_t word;
  logic [CRC_W-1:0] crc_expected;
  logic crc_ok;
  logic sequenced;
  logic [SEQ_W-1:0] expected_seq;
  logic [SEQ_W-1:0] seq_offset;
  logic in_order;
  logic behind;
  logic accept;
  logic duplicate;
  logic gap;
  logic replay_needed;
  logic replay_asked;

  // Input register
  // Only the valid bit is reset. The word is qualified by it and by the CRC.
  // The word is captured in every cycle, because rx_valid arrives at the end
  // of the link cycle and cannot drive the enable of every bit in time.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_valid <= 1'b0;
    end else begin
      word_valid <= rx_valid;
    end
  end

  always_ff @(posedge clk) begin
    word <= word_t'(rx_word);
  end

  // Check CRC and sequence
  lnc_crc16 #(
      .DATA_W(LINK_CTL_W + FLIT_W)
  ) u_crc (
      .data({word.ctl, word.payload}),
      .crc (crc_expected)
  );

  assign crc_ok = crc_expected == word.crc;
  assign good_word = word_valid && crc_ok && !dead;
  assign crc_error = word_valid && !crc_ok && !dead;

  assign sequenced = word.ctl.has_flit || (word.ctl.credit.op != CREDIT_NONE)
      || (word.ctl.circ.op != CIRC_NONE);
  assign seq_offset = word.ctl.seq - expected_seq;
  assign in_order = seq_offset == '0;
  assign behind = seq_offset[SEQ_W-1];

  assign accept = good_word && sequenced && in_order;
  assign duplicate = good_word && sequenced && behind;
  assign gap = good_word && sequenced && !in_order && !behind;

  // Deliver in cycle 1
  assign rx_flit.valid = accept && word.ctl.has_flit;
  assign rx_flit.sb = word.ctl.sb;
  assign rx_flit.data = word.payload;
  assign rx_credit.msg = accept ? word.ctl.credit : '0;
  assign rx_circ.msg = accept ? word.ctl.circ : '0;

  assign accepted = accept;
  assign accepted_seq = word.ctl.seq;

  // Track the next expected word
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected_seq  <= '0;
      own_ack_valid <= 1'b0;
    end else if (accept) begin
      expected_seq  <= expected_seq + 1'b1;
      own_ack_valid <= 1'b1;
    end
  end

  assign own_ack = expected_seq - 1'b1;

  // Ask for a replay once per gap
  // A lost request is covered by the transmitter's replay timeout, so the flag
  // clears only when the missing word arrives.
  assign replay_needed = (gap || crc_error) && !replay_asked;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      replay_asked <= 1'b0;
      replay_due <= 1'b0;
      ack_due <= 1'b0;
    end else begin
      replay_asked <= !accept && (replay_asked || replay_needed);
      replay_due <= replay_needed || (replay_due && !word_sent);
      ack_due <= accept || duplicate || (ack_due && !word_sent);
    end
  end

  // Pass the far side's acknowledgment to the transmitter
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      far_ack_valid <= 1'b0;
      far_replay_req <= 1'b0;
      far_ack <= '0;
    end else begin
      far_ack_valid <= good_word && word.ctl.ack_valid;
      far_replay_req <= good_word && word.ctl.replay_req;
      far_ack <= word.ctl.ack;
    end
  end

endmodule
