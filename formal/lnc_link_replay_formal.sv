// Link replay proof harness

module lnc_link_replay_formal #(
    parameter  int unsigned FLIT_W = 5,
    localparam int unsigned LINK_W = lnc_pkg::link_word_w(FLIT_W)
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   go_dead,
    input logic                                   grant_now,
    input lnc_pkg::flit_sb_t                      flit_sb,
    input logic                                   credit_now,
    input logic                                   circ_now,
    input logic                                   drop,
    input logic                                   corrupt,
    input logic              [$clog2(LINK_W)-1:0] corrupt_bit,
    input logic                                   ack_keep,
    input logic                                   replay_keep,
    input logic              [               7:0] replay_timeout,
    input logic              [               7:0] heartbeat_interval,
    input logic                                   reverse_sent,
    input logic                                   near_ack_valid,
    input logic              [lnc_pkg::SEQ_W-1:0] near_ack,
    input logic                                   near_ack_due,
    input logic                                   near_replay_due
);
  import lnc_pkg::*;

  localparam int unsigned COUNT_W = CIRC_INFO_W;
  localparam int unsigned GRANT_DELAY = 2;
  localparam int unsigned SKID_DEPTH = 4;
  localparam int unsigned CIRC_DEPTH = 2;
  localparam int unsigned WINDOW_W = SEQ_W + 1;

  // Tag credit and circuit messages with their stream counts
  function automatic credit_msg_t credit_tag(logic [COUNT_W-1:0] count);
    return '{op: CREDIT_RETURN, vc: count[VC_W-1:0]};
  endfunction

  function automatic circ_msg_t circ_tag(logic [COUNT_W-1:0] count);
    circ_msg_t message;
    message = '0;
    message.op = CIRC_ACK;
    message.info = CIRC_INFO_W'(count);
    return message;
  endfunction

  lnc_flit_if #(.FLIT_W(FLIT_W)) tx_flit ();
  lnc_flit_if #(.FLIT_W(FLIT_W)) rx_flit ();
  lnc_circ_if tx_circ ();
  lnc_circ_if rx_circ ();
  lnc_credit_if rx_credit ();

  logic started;
  logic dead;
  logic tx_valid;
  logic [LINK_W-1:0] tx_word;
  logic rx_valid;
  logic [LINK_W-1:0] rx_word;
  logic tx_ready;
  logic [GRANT_DELAY-1:0] grant_pipe;
  logic flit_taken;
  logic circ_taken;

  // Tags of the three message streams, counted at both ends
  logic [COUNT_W-1:0] flits_sent;
  logic [COUNT_W-1:0] flits_received;
  logic [COUNT_W-1:0] credits_sent;
  logic [COUNT_W-1:0] credits_received;
  logic [COUNT_W-1:0] circs_sent;
  logic [COUNT_W-1:0] circs_received;

  logic credit_valid;
  credit_msg_t credit_msg;
  logic credit_taken;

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

  // Start from reset
  initial started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Kill the link for good
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dead <= 1'b0;
    end else if (go_dead) begin
      dead <= 1'b1;
    end
  end

  // Grant flits two cycles ahead
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_pipe <= '0;
    end else begin
      grant_pipe <= {grant_pipe[GRANT_DELAY-2:0], grant_now && tx_ready};
    end
  end

  // Number flits, credits and circuit messages in send order
  assign flit_taken = tx_flit.valid && !dead;
  assign circ_taken = tx_circ.msg.op != CIRC_NONE && tx_circ.ready && !dead;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flits_sent   <= '0;
      credits_sent <= '0;
      circs_sent   <= '0;
      credit_valid <= 1'b0;
    end else begin
      flits_sent   <= flits_sent + COUNT_W'(flit_taken);
      credits_sent <= credits_sent + COUNT_W'(credit_taken);
      circs_sent   <= circs_sent + COUNT_W'(circ_taken);
      credit_valid <= (credit_valid && !credit_taken) || credit_now;
    end
  end

  assign tx_flit.valid = grant_pipe[GRANT_DELAY-1];
  assign tx_flit.sb = flit_sb;
  assign tx_flit.data = FLIT_W'(flits_sent);
  assign credit_msg = credit_tag(credits_sent);
  assign tx_circ.msg = circ_now ? circ_tag(circs_sent) : '0;
  assign rx_circ.ready = 1'b1;

  lnc_link_tx #(
      .FLIT_W(FLIT_W)
  ) u_tx (
      .clk               (clk),
      .rst_n             (rst_n),
      .dead              (dead),
      .replay_timeout    (replay_timeout),
      .heartbeat_interval(heartbeat_interval),
      .tx_valid          (tx_valid),
      .tx_word           (tx_word),
      .tx_flit           (tx_flit),
      .tx_circ           (tx_circ),
      .credit_valid      (credit_valid),
      .credit_msg        (credit_msg),
      .credit_taken      (credit_taken),
      .own_ack_valid     (near_ack_valid),
      .own_ack           (near_ack),
      .ack_due           (near_ack_due),
      .replay_due        (near_replay_due),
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
  // One flipped bit stands for any error that the CRC detects.
  assign rx_valid = tx_valid && !drop;
  assign rx_word  = tx_word ^ (corrupt ? (LINK_W'(1) << corrupt_bit) : '0);

  always_comb begin
    assume (corrupt_bit < LINK_W);
  end

  lnc_link_rx #(
      .FLIT_W(FLIT_W)
  ) u_rx (
      .clk           (clk),
      .rst_n         (rst_n),
      .dead          (dead),
      .rx_valid      (rx_valid),
      .rx_word       (rx_word),
      .rx_flit       (rx_flit),
      .rx_credit     (rx_credit),
      .rx_circ       (rx_circ),
      .word_sent     (reverse_sent),
      .own_ack_valid (own_ack_valid),
      .own_ack       (own_ack),
      .ack_due       (),
      .replay_due    (replay_due),
      .far_ack_valid (),
      .far_ack       (),
      .far_replay_req(),
      .good_word     (),
      .crc_error     (),
      .accepted      (),
      .accepted_seq  ()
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

  // Count what the receiver delivers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flits_received   <= '0;
      credits_received <= '0;
      circs_received   <= '0;
    end else begin
      flits_received   <= flits_received + COUNT_W'(rx_flit.valid);
      credits_received <= credits_received + COUNT_W'(rx_credit.msg.op != CREDIT_NONE);
      circs_received   <= circs_received + COUNT_W'(rx_circ.msg.op != CIRC_NONE);
    end
  end

  assign outstanding = next_seq - base_seq;

  // Delivery and window
  // Each stream arrives as its next tag, so nothing is lost, repeated or
  // reordered, and no stream delivers more than was sent.
  always_comb begin
    if (started && rst_n) begin
      a_flit_order : assert (!rx_flit.valid || (rx_flit.data == FLIT_W'(flits_received)));
      a_credit_order :
      assert ((rx_credit.msg.op == CREDIT_NONE) || (rx_credit.msg == credit_tag(credits_received)));
      a_circ_order :
      assert ((rx_circ.msg.op == CIRC_NONE) || (rx_circ.msg == circ_tag(circs_received)));
      a_flit_count :
      assert (COUNT_W'(flits_sent - flits_received) <= COUNT_W'(REPLAY_DEPTH + SKID_DEPTH));
      a_credit_count : assert (COUNT_W'(credits_sent - credits_received) <= COUNT_W'(REPLAY_DEPTH));
      a_circ_count :
      assert (COUNT_W'(circs_sent - circs_received) <= COUNT_W'(REPLAY_DEPTH + CIRC_DEPTH));
      a_window : assert (outstanding <= SEQ_W'(REPLAY_DEPTH));
      a_no_overwrite : assert (!new_word || (outstanding < SEQ_W'(REPLAY_DEPTH)));
      a_skid_room : assert (!skid_overflow);
    end
  end

  // Reach deliveries after a corrupted word
  logic damaged;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      damaged <= 1'b0;
    end else if (u_rx.crc_error) begin
      damaged <= 1'b1;
    end
  end

  always_comb begin
    if (started && rst_n) begin
      c_flit : cover (damaged && rx_flit.valid);
      c_credit : cover (damaged && (rx_credit.msg.op != CREDIT_NONE));
      c_circ : cover (damaged && (rx_circ.msg.op != CIRC_NONE));
    end
  end

  // Keep the word on the wire and its flipped bit
  link_ctl_t wire_ctl;
  logic [FLIT_W-1:0] wire_payload;
  logic [LINK_W-1:0] wire_word;
  logic [LINK_W-1:0] wire_flip;
  logic wire_valid;
  logic wire_sequenced;

  always_ff @(posedge clk) begin
    wire_word  <= tx_word;
    wire_flip  <= corrupt ? (LINK_W'(1) << corrupt_bit) : '0;
    wire_valid <= rx_valid && rst_n;
  end

  assign wire_ctl = link_ctl_t'(wire_word[LINK_W-1-:LINK_CTL_W]);
  assign wire_payload = wire_word[CRC_W+:FLIT_W];
  assign wire_sequenced = wire_ctl.has_flit || (wire_ctl.credit.op != CREDIT_NONE)
      || (wire_ctl.circ.op != CIRC_NONE);

  // Inductive strengthening
  // The tags of the words in the window follow from the counts of each
  // stream in the words before them, and the receiver stands between the
  // oldest unacknowledged word and the newest.
  logic [SEQ_W-1:0] rx_offset;
  logic [SEQ_W-1:0] rx_slot;
  logic [SEQ_W-1:0] slot_seq;
  logic [SEQ_W-1:0] queue_index;
  logic [REPLAY_DEPTH:0][COUNT_W-1:0] flits_before;
  logic [REPLAY_DEPTH:0][COUNT_W-1:0] credits_before;
  logic [REPLAY_DEPTH:0][COUNT_W-1:0] circs_before;
  logic [COUNT_W-1:0] flit_base;
  logic [COUNT_W-1:0] credit_base;
  logic [COUNT_W-1:0] circ_base;
  logic entry_flit;
  logic [FLIT_W-1:0] entry_payload;
  credit_msg_t entry_credit;
  circ_msg_t entry_circ;

  assign rx_offset = u_rx.expected_seq - base_seq;
  assign rx_slot   = u_rx.expected_seq;

  always_comb begin
    flits_before[0]   = '0;
    credits_before[0] = '0;
    circs_before[0]   = '0;
    for (int i = 0; i < REPLAY_DEPTH; i++) begin
      slot_seq = base_seq + SEQ_W'(i);
      flits_before[i+1] = flits_before[i];
      credits_before[i+1] = credits_before[i];
      circs_before[i+1] = circs_before[i];
      if (SEQ_W'(i) < outstanding) begin
        flits_before[i+1] += COUNT_W'(u_tx.replay_buffer[slot_seq[2:0]].has_flit);
        credits_before[i+1] += COUNT_W'(u_tx.replay_buffer[slot_seq[2:0]].credit.op != CREDIT_NONE);
        circs_before[i+1] += COUNT_W'(u_tx.replay_buffer[slot_seq[2:0]].circ.op != CIRC_NONE);
      end
    end
    flit_base   = flits_received - flits_before[rx_offset];
    credit_base = credits_received - credits_before[rx_offset];
    circ_base   = circs_received - circs_before[rx_offset];
  end

  always_comb begin
    if (started && rst_n) begin
      h_send : assert ((send_seq - base_seq) <= outstanding);
      h_rx_window : assert (rx_offset <= outstanding);
      h_running : assert (u_tx.running || (grant_pipe == '0));
      h_skid_count : assert (u_tx.skid_count <= 3'(SKID_DEPTH));
      h_skid_ready : assert (!u_tx.skid_ok || (u_tx.skid_count <= 3'd1));
      h_skid_budget :
      assert (dead
          || ((u_tx.skid_count + 3'(grant_pipe[0]) + 3'(grant_pipe[1])) <= 3'(SKID_DEPTH)));
      h_skid_ptr : assert (u_tx.skid_write == 2'(u_tx.skid_read + u_tx.skid_count[1:0]));
      h_circ_count :
      assert ((u_tx.circ_count <= 2'(CIRC_DEPTH))
          && (u_tx.circ_write == (u_tx.circ_read ^ u_tx.circ_count[0]))
          && (!u_tx.circ_room || (u_tx.circ_count != 2'(CIRC_DEPTH))));
      h_flits_sent :
      assert (dead
          || (flits_sent == flit_base + flits_before[outstanding] + COUNT_W'(u_tx.skid_count)));
      h_credits_sent : assert (credits_sent == credit_base + credits_before[outstanding]);
      h_circs_sent :
      assert (dead
          || (circs_sent == circ_base + circs_before[outstanding] + COUNT_W'(u_tx.circ_count)));
      h_wire : assert (u_rx.word == (wire_word ^ wire_flip));
      h_wire_flip : assert ((wire_flip & (wire_flip - 1'b1)) == '0);
      h_wire_valid : assert (u_rx.word_valid == wire_valid);
      h_wire_kind : assert (!wire_valid || (wire_ctl.heartbeat != wire_sequenced));
      if (wire_valid && wire_sequenced && (wire_ctl.seq == u_rx.expected_seq)) begin
        h_wire_entry :
        assert ((rx_offset < outstanding)
            && (wire_ctl.has_flit == u_tx.replay_buffer[rx_slot[2:0]].has_flit)
            && (!wire_ctl.has_flit || (wire_payload == u_tx.replay_buffer[rx_slot[2:0]].payload))
            && (wire_ctl.credit == u_tx.replay_buffer[rx_slot[2:0]].credit)
            && (wire_ctl.circ == u_tx.replay_buffer[rx_slot[2:0]].circ));
      end
      for (int i = 0; i < REPLAY_DEPTH; i++) begin
        slot_seq = base_seq + SEQ_W'(i);
        entry_flit = u_tx.replay_buffer[slot_seq[2:0]].has_flit;
        entry_payload = u_tx.replay_buffer[slot_seq[2:0]].payload;
        entry_credit = u_tx.replay_buffer[slot_seq[2:0]].credit;
        entry_circ = u_tx.replay_buffer[slot_seq[2:0]].circ;
        if (SEQ_W'(i) < outstanding) begin
          assert (entry_flit || (entry_credit.op != CREDIT_NONE) || (entry_circ.op != CIRC_NONE));
          assert (!entry_flit || (entry_payload == FLIT_W'(flit_base + flits_before[i])));
          assert ((entry_credit.op == CREDIT_NONE) || (entry_credit == credit_tag(
              credit_base + credits_before[i]
          )));
          assert ((entry_circ.op == CIRC_NONE) || (entry_circ == circ_tag(
              circ_base + circs_before[i]
          )));
        end
      end
      for (int j = 0; j < SKID_DEPTH; j++) begin
        queue_index = SEQ_W'(u_tx.skid_read) + SEQ_W'(j);
        if (!dead && (3'(j) < u_tx.skid_count)) begin
          assert (u_tx.skid[queue_index[1:0]].data
              == FLIT_W'(flit_base + flits_before[outstanding] + COUNT_W'(j)));
        end
      end
      for (int j = 0; j < CIRC_DEPTH; j++) begin
        queue_index = SEQ_W'(u_tx.circ_read) + SEQ_W'(j);
        if (!dead && (2'(j) < u_tx.circ_count)) begin
          assert (u_tx.circ_queue[queue_index[0]] ==
                  circ_tag(circ_base + circs_before[outstanding] + COUNT_W'(j)));
        end
      end
      for (int k = 0; k < 2; k++) begin
        if (ack_valid_pipe[k]) begin
          assert (SEQ_W'(u_rx.expected_seq - ack_pipe[k] - 1'b1) <= SEQ_W'(k + 1));
        end
      end
      h_ack_start :
      assert (u_rx.own_ack_valid || ((u_rx.expected_seq == '0) && (ack_valid_pipe == '0)));
    end
  end

endmodule
