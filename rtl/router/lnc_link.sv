// Link layer of one mesh port

module lnc_link #(
    parameter int unsigned FLIT_W = lnc_pkg::FLIT_W_DEFAULT,
    parameter int unsigned NVC = 1 << lnc_pkg::VC_W,
    localparam int unsigned LINK_W = lnc_pkg::link_word_w(FLIT_W)
) (
    input  logic                             clk,
    input  logic                             rst_n,
    // Only the link fields of the configuration are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  lnc_pkg::mesh_cfg_t               cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                             tx_valid,
    output logic                [LINK_W-1:0] tx_word,
    input  logic                             rx_valid,
    input  logic                [LINK_W-1:0] rx_word,
           lnc_flit_if.rx                    tx_flit,
           lnc_credit_if.rx                  tx_credit,
           lnc_credit_if.rx                  tx_answer,
           lnc_circ_if.rx                    tx_circ,
           lnc_flit_if.tx                    rx_flit,
           lnc_credit_if.tx                  rx_credit,
           lnc_circ_if.tx                    rx_circ,
           lnc_link_ctl_if.link              ctl
);
  import lnc_pkg::*;

  localparam int unsigned ERROR_W = 9;
  localparam int unsigned WINDOW_W = 16;
  localparam int unsigned BUCKETS = 8;
  localparam int unsigned BUCKET_AW = $clog2(BUCKETS);
  localparam int unsigned BUCKET_W = WINDOW_W - BUCKET_AW + 1;
  localparam int unsigned TIMER_W = 8;

  logic dead;
  logic word_sent;
  logic own_ack_valid;
  logic [SEQ_W-1:0] own_ack;
  logic ack_due;
  logic replay_due;
  logic far_ack_valid;
  logic [SEQ_W-1:0] far_ack;
  logic far_replay_req;
  logic good_word;
  logic crc_error;
  logic crc_error_q;
  logic replay_q;
  logic replay_start;
  logic credit_valid;
  credit_msg_t credit_msg;
  logic credit_taken;
  logic tx_ready;
  logic [7:0] heartbeat_interval;

  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic accepted;
  logic [SEQ_W-1:0] accepted_seq;
  logic new_word;
  logic [SEQ_W-1:0] next_seq;
  logic [SEQ_W-1:0] base_seq;
  logic [SEQ_W-1:0] send_seq;
  logic skid_overflow;
  logic credit_overflow;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [TIMER_W-1:0] silence_timer;
  logic [7:0] silence_limit;
  logic timeout_lowered;
  logic silence_expired;
  logic [BUCKET_W-1:0] bucket_length;
  logic [BUCKET_W-1:0] bucket_timer;
  logic bucket_end;
  logic [BUCKET_AW-1:0] bucket_oldest;
  logic [ERROR_W-1:0] bucket_count[BUCKETS];
  logic [ERROR_W-1:0] current_count;
  logic [1:0] new_errors;
  logic [ERROR_W-1:0] error_count;
  logic [ERROR_W-1:0] error_next;
  logic errors_exceeded;

  // Send a heartbeat four times per timeout
  assign heartbeat_interval = cfg.heartbeat_timeout >> 2;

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
      .word_sent     (word_sent),
      .own_ack_valid (own_ack_valid),
      .own_ack       (own_ack),
      .ack_due       (ack_due),
      .replay_due    (replay_due),
      .far_ack_valid (far_ack_valid),
      .far_ack       (far_ack),
      .far_replay_req(far_replay_req),
      .good_word     (good_word),
      .crc_error     (crc_error),
      .accepted      (accepted),
      .accepted_seq  (accepted_seq)
  );

  lnc_link_credit #(
      .NVC(NVC)
  ) u_credit (
      .clk         (clk),
      .rst_n       (rst_n),
      .dead        (dead),
      .in_msg      (tx_credit.msg),
      .answer_msg  (tx_answer.msg),
      .staged_valid(credit_valid),
      .staged_msg  (credit_msg),
      .staged_taken(credit_taken),
      .overflow    (credit_overflow)
  );

  lnc_link_tx #(
      .FLIT_W(FLIT_W)
  ) u_tx (
      .clk               (clk),
      .rst_n             (rst_n),
      .dead              (dead),
      .replay_timeout    (cfg.replay_timeout),
      .heartbeat_interval(heartbeat_interval),
      .tx_valid          (tx_valid),
      .tx_word           (tx_word),
      .tx_flit           (tx_flit),
      .tx_circ           (tx_circ),
      .credit_valid      (credit_valid),
      .credit_msg        (credit_msg),
      .credit_taken      (credit_taken),
      .own_ack_valid     (own_ack_valid),
      .own_ack           (own_ack),
      .ack_due           (ack_due),
      .replay_due        (replay_due),
      .far_ack_valid     (far_ack_valid),
      .far_ack           (far_ack),
      .far_replay_req    (far_replay_req),
      .word_sent         (word_sent),
      .tx_ready          (tx_ready),
      .replay_start      (replay_start),
      .new_word          (new_word),
      .next_seq          (next_seq),
      .base_seq          (base_seq),
      .send_seq          (send_seq),
      .skid_overflow     (skid_overflow)
  );

  // Detect silence
  // A lowered timeout restarts the count. The neighbor's last heartbeat was
  // spaced for the old value, and the silence counted so far could already
  // exceed the new one.
  always_ff @(posedge clk) begin
    silence_limit <= cfg.heartbeat_timeout;
  end

  assign timeout_lowered = cfg.heartbeat_timeout < silence_limit;
  assign silence_expired = !good_word && (({1'b0, silence_timer} + 1'b1) >= {1'b0, silence_limit});

  always_ff @(posedge clk) begin
    if (!rst_n || good_word || timeout_lowered) begin
      silence_timer <= '0;
    end else if (silence_timer != '1) begin
      silence_timer <= silence_timer + 1'b1;
    end
  end

  // Register the error pulses
  // Errors are counted one cycle after they occur. Every error moves by the
  // same cycle, so the window keeps its length, and the transmitter's replay
  // decision stays off the counter's adders.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      crc_error_q <= 1'b0;
      replay_q <= 1'b0;
    end else begin
      crc_error_q <= crc_error;
      replay_q <= replay_start;
    end
  end

  // Count errors over a sliding window of sub-windows
  // The sum covers the current sub-window and the eight before it, so any
  // ERROR_WINDOW consecutive cycles are inside it and errors at most
  // 9 * bucket_length - 1 cycles apart can add up.
  assign bucket_length = BUCKET_W'((({1'b0, cfg.error_window} + (WINDOW_W + 1)'(BUCKETS - 1))
      >> BUCKET_AW));
  assign bucket_end = (bucket_timer + 1'b1) >= bucket_length;
  assign new_errors = 2'(crc_error_q) + 2'(replay_q);

  always_ff @(posedge clk) begin
    if (!rst_n || bucket_end) begin
      bucket_timer <= '0;
    end else begin
      bucket_timer <= bucket_timer + 1'b1;
    end
  end

  // Retire the oldest sub-window at each sub-window end
  // The sum cannot wrap, because the link dies one cycle after it passes
  // ERROR_THRESHOLD and a dead link reports at most one more registered error.
  always_comb begin
    error_next = error_count + ERROR_W'(new_errors);
    if (bucket_end) begin
      error_next = error_next - bucket_count[bucket_oldest];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.error_window == '0) begin
      error_count   <= '0;
      current_count <= '0;
      bucket_oldest <= '0;
      for (int b = 0; b < BUCKETS; b++) begin
        bucket_count[b] <= '0;
      end
    end else begin
      error_count <= error_next;
      if (bucket_end) begin
        bucket_count[bucket_oldest] <= current_count + ERROR_W'(new_errors);
        bucket_oldest <= bucket_oldest + 1'b1;
        current_count <= '0;
      end else begin
        current_count <= current_count + ERROR_W'(new_errors);
      end
    end
  end

  assign errors_exceeded = error_count > ERROR_W'(cfg.error_threshold);

  // Declare the link dead until reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dead <= 1'b0;
    end else if (ctl.force_dead || silence_expired || errors_exceeded) begin
      dead <= 1'b1;
    end
  end

  // Report status and events
  assign ctl.crc_error = crc_error_q;
  assign ctl.replay = replay_q;
  assign ctl.dead = dead;
  assign ctl.tx_ready = tx_ready;

endmodule
