// Link checker

module lnc_link_chk #(
    parameter  int unsigned FLIT_W = lnc_pkg::FLIT_W_DEFAULT,
    localparam int unsigned LINK_W = lnc_pkg::link_word_w(FLIT_W)
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      dead,
    input logic                                      tx_valid,
    input logic                 [        LINK_W-1:0] tx_word,
    input logic                                      tx_ready,
    input logic                                      new_word,
    input logic                 [lnc_pkg::SEQ_W-1:0] next_seq,
    input logic                 [lnc_pkg::SEQ_W-1:0] base_seq,
    input logic                 [lnc_pkg::SEQ_W-1:0] send_seq,
    input logic                                      accepted,
    input logic                 [lnc_pkg::SEQ_W-1:0] accepted_seq,
    input logic                                      rx_flit_valid,
    input lnc_pkg::credit_msg_t                      rx_credit_msg,
    input lnc_pkg::circ_msg_t                        rx_circ_msg,
    input logic                                      rx_circ_ready,
    input logic                                      skid_overflow,
    input logic                                      credit_overflow,
    input logic                                      good_word,
    input logic                 [               7:0] heartbeat_timeout,
    input logic                                      silence_expired,
    input logic                 [               8:0] error_count,
    input logic                 [               8:0] current_count,
    input logic                 [               8:0] bucket_count     [8]
);
  import lnc_pkg::*;

  link_ctl_t tx_ctl;
  logic tx_sequenced;
  logic delivering;
  logic [SEQ_W-1:0] outstanding;
  logic [SEQ_W-1:0] send_offset;
  logic [SEQ_W-1:0] model_next_seq;
  logic [SEQ_W-1:0] model_rx_seq;

  assign tx_ctl = link_ctl_t'(tx_word[LINK_W-1-:LINK_CTL_W]);
  assign tx_sequenced = tx_ctl.has_flit || (tx_ctl.credit.op != CREDIT_NONE)
      || (tx_ctl.circ.op != CIRC_NONE);
  assign delivering = rx_flit_valid || (rx_credit_msg.op != CREDIT_NONE)
      || (rx_circ_msg.op != CIRC_NONE);
  assign outstanding = next_seq - base_seq;
  assign send_offset = send_seq - base_seq;

  logic [8:0] window_sum;

  // Add up the sub-window counts
  always_comb begin
    window_sum = current_count;
    for (int b = 0; b < 8; b++) begin
      window_sum = window_sum + bucket_count[b];
    end
  end

  // Count new words and accepted words
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_next_seq <= '0;
      model_rx_seq   <= '0;
    end else begin
      model_next_seq <= model_next_seq + SEQ_W'(new_word);
      model_rx_seq   <= model_rx_seq + SEQ_W'(accepted);
    end
  end

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {dead, tx_valid, tx_ready, new_word, accepted}
  ))
  else $error("unknown link control output");

  a_window :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= SEQ_W'(REPLAY_DEPTH))
  else $error("%0d unacknowledged words exceed the replay buffer", outstanding);

  a_new_word_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      new_word |-> outstanding < SEQ_W'(REPLAY_DEPTH))
  else $error("new word %0d overwrites an unacknowledged replay entry", next_seq);

  a_send_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) send_offset <= outstanding)
  else $error("send pointer %0d outside window %0d..%0d", send_seq, base_seq, next_seq);

  a_base_forward :
  assert property (@(posedge clk) disable iff (!rst_n) base_seq - $past(
      base_seq
  ) <= $past(
      outstanding
  ))
  else $error("acknowledged pointer moved back to %0d", base_seq);

  a_seq_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n) new_word |-> next_seq == model_next_seq)
  else $error("new word numbered %0d, expected %0d", next_seq, model_next_seq);

  a_tx_seq :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid && tx_sequenced |-> tx_ctl.seq == send_seq)
  else $error("word sent with sequence %0d, send pointer %0d", tx_ctl.seq, send_seq);

  a_heartbeat_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid |-> tx_ctl.heartbeat == !tx_sequenced)
  else $error("heartbeat mark disagrees with the word's contents");

  a_rx_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) accepted |-> accepted_seq == model_rx_seq)
  else $error("accepted word %0d, expected %0d", accepted_seq, model_rx_seq);

  a_deliver_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) delivering |-> accepted)
  else $error("delivery without an accepted word");

  a_no_tx_dead :
  assert property (@(posedge clk) disable iff (!rst_n) dead |-> !tx_valid)
  else $error("dead link transmits");

  a_no_rx_dead :
  assert property (@(posedge clk) disable iff (!rst_n) dead |-> !delivering)
  else $error("dead link delivers");

  a_dead_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) dead |=> dead)
  else $error("dead link came back");

  a_rx_circ_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rx_circ_msg.op != CIRC_NONE) |-> rx_circ_ready)
  else $error("circuit message consumer not ready");

  a_skid_room :
  assert property (@(posedge clk) disable iff (!rst_n) !skid_overflow)
  else $error("flit arrived with the skid queue full");

  a_error_sum :
  assert property (@(posedge clk) disable iff (!rst_n) error_count == window_sum)
  else $error("error count %0d differs from the sub-window sum %0d", error_count, window_sum);

  // Time the oldest unacknowledged word
  // A replay start is the only step that moves the send pointer away from the
  // newest word. The replay timer fires at most 255 cycles after the last
  // acknowledgment or the end of a replay, so the oldest word is acknowledged
  // or replayed within BASE_WAIT cycles on any channel.
  localparam int unsigned BASE_WAIT = 2 ** 8 + 2 * REPLAY_DEPTH;

  logic [SEQ_W-1:0] unsent;
  logic [SEQ_W-1:0] unsent_last;
  logic [SEQ_W-1:0] base_last;
  logic replay_seen;
  logic [9:0] base_wait;

  assign unsent = next_seq - send_seq;
  assign replay_seen = unsent > unsent_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unsent_last <= '0;
      base_last   <= '0;
      base_wait   <= '0;
    end else begin
      unsent_last <= unsent;
      base_last   <= base_seq;
      if (dead || (outstanding == '0) || (base_seq != base_last) || replay_seen) begin
        base_wait <= '0;
      end else if (base_wait != '1) begin
        base_wait <= base_wait + 1'b1;
      end
    end
  end

  a_oldest_progress :
  assert property (@(posedge clk) disable iff (!rst_n) base_wait <= 10'(BASE_WAIT))
  else $error("word %0d unacknowledged and not replayed for %0d cycles", base_seq, base_wait);

  // Count silence from the last good word or the last lowered timeout
  logic [7:0] timeout_last;
  logic [8:0] silent_cycles;

  always_ff @(posedge clk) begin
    timeout_last <= heartbeat_timeout;
    if (!rst_n || good_word || (heartbeat_timeout < timeout_last)) begin
      silent_cycles <= '0;
    end else if (silent_cycles != '1) begin
      silent_cycles <= silent_cycles + 1'b1;
    end
  end

  a_silence_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      silence_expired |-> !good_word && (10'(silent_cycles) + 10'd1 >= 10'(timeout_last)))
  else
    $error("link declared dead after %0d silent cycles, timeout %0d", silent_cycles, timeout_last);

  a_credit_room :
  assert property (@(posedge clk) disable iff (!rst_n) !credit_overflow)
  else $error("credit message lost: pending count full or VC out of range");

endmodule
