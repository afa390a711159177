// Link transmitter

module lnc_link_tx #(
    parameter  int unsigned FLIT_W = lnc_pkg::FLIT_W_DEFAULT,
    localparam int unsigned LINK_W = lnc_pkg::link_word_w(FLIT_W)
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      dead,
    input  logic                 [               7:0] replay_timeout,
    input  logic                 [               7:0] heartbeat_interval,
    output logic                                      tx_valid,
    output logic                 [        LINK_W-1:0] tx_word,
           lnc_flit_if.rx                             tx_flit,
           lnc_circ_if.rx                             tx_circ,
    input  logic                                      credit_valid,
    input  lnc_pkg::credit_msg_t                      credit_msg,
    output logic                                      credit_taken,
    input  logic                                      own_ack_valid,
    input  logic                 [lnc_pkg::SEQ_W-1:0] own_ack,
    input  logic                                      ack_due,
    input  logic                                      replay_due,
    input  logic                                      far_ack_valid,
    input  logic                 [lnc_pkg::SEQ_W-1:0] far_ack,
    input  logic                                      far_replay_req,
    output logic                                      word_sent,
    output logic                                      tx_ready,
    output logic                                      replay_start,
    output logic                                      new_word,
    output logic                 [lnc_pkg::SEQ_W-1:0] next_seq,
    output logic                 [lnc_pkg::SEQ_W-1:0] base_seq,
    output logic                 [lnc_pkg::SEQ_W-1:0] send_seq,
    output logic                                      skid_overflow
);
  import lnc_pkg::*;

  localparam int unsigned SLOT_W = $clog2(REPLAY_DEPTH);
  localparam int unsigned SKID_DEPTH = 4;
  localparam int unsigned SKID_AW = $clog2(SKID_DEPTH);
  localparam int unsigned GRANT_LEAD = 3;
  localparam int unsigned CIRC_DEPTH = 2;
  localparam int unsigned TIMER_W = 8;

  typedef struct packed {
    link_ctl_t         ctl;
    logic [FLIT_W-1:0] payload;
    logic [CRC_W-1:0]  crc;
  } word_t;

  // Replay buffer entry, without sequence and acknowledgment
  typedef struct packed {
    logic              has_flit;
    flit_sb_t          sb;
    credit_msg_t       credit;
    circ_msg_t         circ;
    logic [FLIT_W-1:0] payload;
  } entry_t;

  typedef struct packed {
    flit_sb_t          sb;
    logic [FLIT_W-1:0] data;
  } flit_t;

  entry_t replay_buffer[REPLAY_DEPTH];
  flit_t skid[SKID_DEPTH];
  logic [SKID_AW-1:0] skid_read;
  logic [SKID_AW-1:0] skid_write;
  logic [SKID_AW:0] skid_count;
  logic [SKID_AW:0] skid_count_next;
  logic skid_push;
  logic skid_pop;
  logic skid_ok;

  circ_msg_t circ_queue[CIRC_DEPTH];
  logic circ_read;
  logic circ_write;
  logic [1:0] circ_count;
  logic circ_push;
  logic circ_pop;
  logic circ_avail;
  logic circ_room;
  logic running;

  logic [SEQ_W-1:0] outstanding;
  logic replaying;
  logic buffer_full;
  logic flit_avail;
  flit_t new_flit;
  entry_t new_entry;
  entry_t replay_entry;
  logic send_new;
  logic send_replay;
  logic send_heartbeat;
  word_t word;
  logic [CRC_W-1:0] word_crc;

  logic [SEQ_W-1:0] ack_delta;
  logic ack_advance;
  logic [SEQ_W-1:0] base_next;
  logic [SEQ_W-1:0] next_after;
  logic [SEQ_W-1:0] send_after;
  logic [SEQ_W-1:0] send_offset;
  logic [TIMER_W-1:0] replay_timer;
  logic timer_expired;
  logic [TIMER_W-1:0] idle_timer;
  logic heartbeat_due;

  // Window state
  assign outstanding = next_seq - base_seq;
  assign buffer_full = outstanding == SEQ_W'(REPLAY_DEPTH);
  assign replaying   = send_seq != next_seq;

  // Ignore the crossbar until the first cycle out of reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  // Choose the flit of a new word
  assign flit_avail = (skid_count != '0) || (tx_flit.valid && running);
  assign new_flit = (skid_count != '0) ? skid[skid_read] : flit_t'{
          sb: tx_flit.sb,
          data: tx_flit.data
      };
  assign circ_avail = circ_count != '0;

  always_comb begin
    new_entry = '0;
    new_entry.has_flit = flit_avail;
    if (flit_avail) begin
      new_entry.sb = new_flit.sb;
      new_entry.payload = new_flit.data;
    end
    if (credit_valid) begin
      new_entry.credit = credit_msg;
    end
    if (circ_avail) begin
      new_entry.circ = circ_queue[circ_read];
    end
  end

  // Pick the word for this cycle
  // Replays go first, then new words while the buffer has room, then a
  // heartbeat when an acknowledgment or replay request waits or the line idled.
  assign send_replay = !dead && replaying;
  assign send_new = !dead && !replaying && !buffer_full
      && (flit_avail || credit_valid || circ_avail);
  assign send_heartbeat = !dead && !send_replay && !send_new
      && (ack_due || replay_due || heartbeat_due);

  assign replay_entry = replay_buffer[send_seq[SLOT_W-1:0]];

  always_comb begin
    word = '0;
    if (send_replay) begin
      word.ctl.has_flit = replay_entry.has_flit;
      word.ctl.sb = replay_entry.sb;
      word.ctl.credit = replay_entry.credit;
      word.ctl.circ = replay_entry.circ;
      word.payload = replay_entry.payload;
      word.ctl.seq = send_seq;
    end else if (send_new) begin
      word.ctl.has_flit = new_entry.has_flit;
      word.ctl.sb = new_entry.sb;
      word.ctl.credit = new_entry.credit;
      word.ctl.circ = new_entry.circ;
      word.payload = new_entry.payload;
      word.ctl.seq = next_seq;
    end else begin
      word.ctl.heartbeat = 1'b1;
      word.ctl.seq = next_seq;
    end
    word.ctl.ack_valid = own_ack_valid;
    word.ctl.ack = own_ack;
    word.ctl.replay_req = replay_due;
    word.crc = word_crc;
  end

  lnc_crc16 #(
      .DATA_W(LINK_CTL_W + FLIT_W)
  ) u_crc (
      .data({word.ctl, word.payload}),
      .crc (word_crc)
  );

  assign tx_valid = send_replay || send_new || send_heartbeat;
  assign tx_word = LINK_W'(word);
  assign word_sent = tx_valid;
  assign new_word = send_new;
  assign credit_taken = send_new && credit_valid;

  // Store new words for replay
  always_ff @(posedge clk) begin
    if (send_new) begin
      replay_buffer[next_seq[SLOT_W-1:0]] <= new_entry;
    end
  end

  // Apply the far side's acknowledgment
  // Acknowledgments arrive in order, so one outside the window is stale.
  assign ack_delta = far_ack + 1'b1 - base_seq;
  assign ack_advance = far_ack_valid && (ack_delta != '0) && (ack_delta <= outstanding);
  assign base_next = ack_advance ? far_ack + 1'b1 : base_seq;

  // Advance the send pointer past acknowledged words
  assign next_after = next_seq + SEQ_W'(send_new);
  assign send_offset = send_seq + SEQ_W'(send_new || send_replay) - base_seq;
  assign send_after = (ack_advance && (send_offset < ack_delta)) ? base_next
      : send_seq + SEQ_W'(send_new || send_replay);

  // Go back to the oldest word on request or timeout
  assign timer_expired = (outstanding != '0) && !replaying && (replay_timer >= replay_timeout);
  assign replay_start = !dead && (far_replay_req || timer_expired) && (next_after != base_next);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_seq <= '0;
      base_seq <= '0;
      send_seq <= '0;
    end else begin
      next_seq <= next_after;
      base_seq <= base_next;
      send_seq <= replay_start ? base_next : send_after;
    end
  end

  // Time the oldest word
  always_ff @(posedge clk) begin
    if (!rst_n || ack_advance || replay_start || replaying || (next_after == base_next)) begin
      replay_timer <= '0;
    end else if (replay_timer != '1) begin
      replay_timer <= replay_timer + 1'b1;
    end
  end

  // Time the idle line
  // The count includes the current cycle, so a heartbeat leaves exactly one
  // interval after the previous word.
  assign heartbeat_due = idle_timer >= heartbeat_interval;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      idle_timer <= '0;
    end else if (tx_valid) begin
      idle_timer <= TIMER_W'(1);
    end else if (idle_timer != '1) begin
      idle_timer <= idle_timer + 1'b1;
    end
  end

  // Queue flits that cannot go at once
  assign skid_pop = send_new && (skid_count != '0);
  assign skid_push = tx_flit.valid && running && !dead && ((skid_count != '0) || !send_new);
  assign skid_overflow = skid_push && !skid_pop && (skid_count == (SKID_AW + 1)'(SKID_DEPTH));
  assign skid_count_next = skid_count + (SKID_AW + 1)'(skid_push) - (SKID_AW + 1)'(skid_pop);

  always_ff @(posedge clk) begin
    if (skid_push) begin
      skid[skid_write] <= flit_t'{sb: tx_flit.sb, data: tx_flit.data};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || dead) begin
      skid_read <= '0;
      skid_write <= '0;
      skid_count <= '0;
      skid_ok <= 1'b0;
    end else begin
      skid_read <= skid_read + SKID_AW'(skid_pop);
      skid_write <= skid_write + SKID_AW'(skid_push);
      skid_count <= skid_count_next;
      skid_ok <= skid_count_next <= (SKID_AW + 1)'(SKID_DEPTH - GRANT_LEAD);
    end
  end

  // Accept a grant only when its flit will find room
  // Flits granted now reach the link two cycles later, behind up to two
  // earlier grants, so the queue keeps three entries free.
  assign tx_ready = skid_ok || dead;

  // Queue circuit messages
  assign tx_circ.ready = circ_room || dead;
  assign circ_push = (tx_circ.msg.op != CIRC_NONE) && circ_room && !dead;
  assign circ_pop = send_new && circ_avail;

  always_ff @(posedge clk) begin
    if (circ_push) begin
      circ_queue[circ_write] <= tx_circ.msg;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || dead) begin
      circ_read  <= 1'b0;
      circ_write <= 1'b0;
      circ_count <= '0;
      circ_room  <= 1'b0;
    end else begin
      circ_read  <= circ_read ^ circ_pop;
      circ_write <= circ_write ^ circ_push;
      circ_count <= circ_count + 2'(circ_push) - 2'(circ_pop);
      circ_room  <= (circ_count + 2'(circ_push) - 2'(circ_pop)) != 2'(CIRC_DEPTH);
    end
  end

endmodule
