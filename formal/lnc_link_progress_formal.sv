// Link replay progress harness

module lnc_link_progress_formal #(
    parameter int unsigned FLIT_W = 1,
    parameter int unsigned REPLAY_TIMEOUT = 8,
    parameter int unsigned FAULTS = 0,
    parameter int unsigned WORD_BOUND = 19,
    localparam int unsigned LINK_W = lnc_pkg::link_word_w(FLIT_W)
) (
    input logic clk,
    input logic rst_n,
    input logic grant_now,
    input logic drop,
    input logic corrupt,
    input logic ack_keep,
    input logic replay_keep,
    input logic watch_word
);
  import lnc_pkg::*;

  localparam int unsigned GRANT_DELAY = 2;
  localparam int unsigned SKID_DEPTH = 4;
  localparam int unsigned AGE_W = 8;
  localparam int unsigned FAULT_W = 4;

  lnc_flit_if #(.FLIT_W(FLIT_W)) tx_flit ();
  lnc_flit_if #(.FLIT_W(FLIT_W)) rx_flit ();
  lnc_circ_if tx_circ ();
  lnc_circ_if rx_circ ();
  lnc_credit_if rx_credit ();

  logic started;
  logic tx_valid;
  logic [LINK_W-1:0] tx_word;
  logic rx_valid;
  logic [LINK_W-1:0] rx_word;
  logic tx_ready;
  logic [GRANT_DELAY-1:0] grant_pipe;
  logic credit_valid;

  logic own_ack_valid;
  logic [SEQ_W-1:0] own_ack;
  logic replay_due;
  logic [1:0] ack_valid_pipe;
  logic [1:0][SEQ_W-1:0] ack_pipe;
  logic [1:0] replay_pipe;

  logic new_word;
  logic [SEQ_W-1:0] next_seq;
  logic [SEQ_W-1:0] base_seq;
  logic [SEQ_W-1:0] send_seq;
  logic [SEQ_W-1:0] outstanding;
  logic skid_overflow;
  logic accepted;
  logic reachable;
  logic [SEQ_W-1:0] accepted_seq;

  // Start in any state that the safety invariants allow
  // The link_replay proof shows that they hold in every reachable state, so a
  // bound shown from all of them holds at any time after reset, whatever the
  // link went through before.
  initial started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    assume (rst_n);
    if (!started) assume (reachable);
  end

  // Grant flits two cycles ahead
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_pipe <= '0;
    end else begin
      grant_pipe <= {grant_pipe[GRANT_DELAY-2:0], grant_now && tx_ready};
    end
  end

  assign tx_flit.valid = grant_pipe[GRANT_DELAY-1];
  assign tx_flit.sb = '0;
  assign tx_flit.data = '0;
  assign tx_circ.msg = '0;
  assign rx_circ.ready = 1'b1;
  assign credit_valid = 1'b0;

  lnc_link_tx #(
      .FLIT_W(FLIT_W)
  ) u_tx (
      .clk               (clk),
      .rst_n             (rst_n),
      .dead              (1'b0),
      .replay_timeout    (8'(REPLAY_TIMEOUT)),
      .heartbeat_interval(8'hff),
      .tx_valid          (tx_valid),
      .tx_word           (tx_word),
      .tx_flit           (tx_flit),
      .tx_circ           (tx_circ),
      .credit_valid      (credit_valid),
      .credit_msg        ('{op: CREDIT_RETURN, vc: '0}),
      .credit_taken      (),
      .own_ack_valid     (1'b0),
      .own_ack           ('0),
      .ack_due           (1'b0),
      .replay_due        (1'b0),
      .far_ack_valid     (ack_valid_pipe[1]),
      .far_ack           (ack_pipe[1]),
      .far_replay_req    (replay_pipe[1]),
      .word_sent         (),
      .tx_ready          (tx_ready),
      .replay_start      (),
      .new_word          (new_word),
      .next_seq          (next_seq),
      .base_seq          (base_seq),
      .send_seq          (send_seq),
      .skid_overflow     (skid_overflow)
  );

  // Drop or corrupt words on the wire
  // The CRC finds every single-bit error, so one flipped bit stands for any
  // detected error.
  assign rx_valid = tx_valid && !drop;
  assign rx_word  = tx_word ^ (corrupt ? LINK_W'(1) : '0);

  lnc_link_rx #(
      .FLIT_W(FLIT_W)
  ) u_rx (
      .clk           (clk),
      .rst_n         (rst_n),
      .dead          (1'b0),
      .rx_valid      (rx_valid),
      .rx_word       (rx_word),
      .rx_flit       (rx_flit),
      .rx_credit     (rx_credit),
      .rx_circ       (rx_circ),
      .word_sent     (1'b1),
      .own_ack_valid (own_ack_valid),
      .own_ack       (own_ack),
      .ack_due       (),
      .replay_due    (replay_due),
      .far_ack_valid (),
      .far_ack       (),
      .far_replay_req(),
      .good_word     (),
      .crc_error     (),
      .accepted      (accepted),
      .accepted_seq  (accepted_seq)
  );

  // Return acknowledgments and replay requests in order, some lost
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ack_valid_pipe <= '0;
      ack_pipe <= '0;
      replay_pipe <= '0;
    end else begin
      ack_valid_pipe <= {ack_valid_pipe[0], own_ack_valid && ack_keep};
      ack_pipe <= {ack_pipe[0], own_ack};
      replay_pipe <= {replay_pipe[0], replay_due && replay_keep};
    end
  end

  // Limit the faults
  // A word lost or damaged on the wire and a cycle whose acknowledgment is
  // lost each count as one fault. Replay requests can all be lost.
  logic [FAULT_W-1:0] faults;
  logic fault_now;

  assign fault_now = (tx_valid && (drop || corrupt)) || (own_ack_valid && !ack_keep);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      faults <= '0;
    end else if (fault_now && (faults != '1)) begin
      faults <= faults + 1'b1;
    end
  end

  always_comb begin
    assume (FAULT_W'(faults + FAULT_W'(fault_now)) <= FAULT_W'(FAULTS));
  end

  // Watch one sequenced word
  logic word_armed;
  logic word_done;
  logic [SEQ_W-1:0] word_seq;
  logic [AGE_W-1:0] word_age;

  initial begin
    faults = '0;
    word_armed = 1'b0;
    word_done = 1'b0;
    word_age = '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_armed <= 1'b0;
      word_done  <= 1'b0;
      word_seq   <= '0;
      word_age   <= '0;
    end else if (!word_armed) begin
      word_armed <= watch_word && new_word;
      word_seq   <= next_seq;
      word_age   <= '0;
    end else if (!word_done) begin
      word_done <= accepted && (accepted_seq == word_seq);
      word_age  <= word_age + 1'b1;
    end
  end

  assign outstanding = next_seq - base_seq;

  // Keep the word on the wire and its flipped bit
  logic [LINK_W-1:0] wire_word;
  logic wire_flip;
  logic wire_valid;
  link_ctl_t wire_ctl;
  logic wire_sequenced;
  logic [SEQ_W-1:0] rx_offset;
  logic [SEQ_W-1:0] slot_seq;

  always_ff @(posedge clk) begin
    wire_word  <= tx_word;
    wire_flip  <= corrupt;
    wire_valid <= rx_valid;
  end

  assign wire_ctl = link_ctl_t'(wire_word[LINK_W-1-:LINK_CTL_W]);
  assign wire_sequenced = wire_ctl.has_flit || (wire_ctl.credit.op != CREDIT_NONE)
      || (wire_ctl.circ.op != CIRC_NONE);
  assign rx_offset = u_rx.expected_seq - base_seq;

  // Invariants of the sequence numbers, from the link_replay proof
  always_comb begin
    reachable = (outstanding <= SEQ_W'(REPLAY_DEPTH))
        && ((send_seq - base_seq) <= outstanding)
        && (rx_offset <= outstanding)
        && (u_tx.running || (grant_pipe == '0))
        && (u_tx.skid_count <= 3'(SKID_DEPTH))
        && (!u_tx.skid_ok || (u_tx.skid_count <= 3'd1))
        && ((u_tx.skid_count + 3'(grant_pipe[0]) + 3'(grant_pipe[1])) <= 3'(SKID_DEPTH))
        && (u_tx.skid_write == 2'(u_tx.skid_read + u_tx.skid_count[1:0]))
        && (u_tx.circ_count == '0)
        && (u_rx.word == (wire_word ^ LINK_W'(wire_flip)))
        && (u_rx.word_valid == wire_valid)
        && (!wire_valid || (wire_ctl.heartbeat != wire_sequenced))
        && (!wire_valid || !wire_sequenced || (wire_ctl.seq != u_rx.expected_seq)
            || (rx_offset < outstanding))
        && (u_rx.own_ack_valid || ((u_rx.expected_seq == '0) && (ack_valid_pipe == '0)));
    for (int i = 0; i < REPLAY_DEPTH; i++) begin
      slot_seq = base_seq + SEQ_W'(i);
      if (SEQ_W'(i) < outstanding) begin
        reachable &= u_tx.replay_buffer[slot_seq[2:0]].has_flit
            || (u_tx.replay_buffer[slot_seq[2:0]].credit.op != CREDIT_NONE)
            || (u_tx.replay_buffer[slot_seq[2:0]].circ.op != CIRC_NONE);
      end
    end
    for (int k = 0; k < 2; k++) begin
      if (ack_valid_pipe[k]) begin
        reachable &= SEQ_W'(u_rx.expected_seq - ack_pipe[k] - 1'b1) <= SEQ_W'(k + 1);
      end
    end
  end

  // Progress and room
  // A word is accepted within WORD_BOUND cycles of entering the replay
  // buffer. Order and single delivery are the subject of link_replay.
  always_comb begin
    if (started && rst_n) begin
      a_word_progress : assert (!word_armed || word_done || (word_age <= AGE_W'(WORD_BOUND)));
      a_window : assert (outstanding <= SEQ_W'(REPLAY_DEPTH));
      a_no_overwrite : assert (!new_word || (outstanding < SEQ_W'(REPLAY_DEPTH)));
      a_skid_room : assert (!skid_overflow);
    end
  end

endmodule
