// Stream receiver checker

module lnc_axis_ni_recv_chk #(
    parameter int CHANNELS = 4,
    parameter int CHANNEL_SEGMENTS = 4,
    localparam int CH_W = (CHANNELS > 1) ? $clog2(CHANNELS) : 1,
    localparam int PLACES = lnc_axis_ni_pkg::pow2_ceil(CHANNEL_SEGMENTS),
    localparam int SLOT_W = (PLACES > 1) ? $clog2(PLACES) : 1,
    localparam int MSG_SLOT_W = lnc_axis_ni_pkg::MSG_SLOT_W
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  credit_valid,
    input logic                  credit_ready,
    input logic                  seg_keep,
    input logic [      CH_W-1:0] wr_ch,
    input logic [           7:0] wr_seq,
    input logic                  start,
    input logic                  start_end,
    input logic [      CH_W-1:0] pick,
    input logic                  pick_first,
    input logic [MSG_SLOT_W-1:0] pick_msg,
    input logic [MSG_SLOT_W-1:0] open_slot   [CHANNELS],
    input logic [  CHANNELS-1:0] skip,
    input logic [  CHANNELS-1:0] close,
    input logic [           7:0] head_seq    [CHANNELS],
    input logic [           7:0] known       [CHANNELS],
    input logic [  CHANNELS-1:0] in_msg,
    input logic [  CHANNELS-1:0] quiet_end,
    input logic                  hdr_pend,
    input logic [  CHANNELS-1:0] key_valid,
    input logic [  CHANNELS-1:0] discard
);

  logic [7:0] place_seq[CHANNELS][PLACES];

  // Record the number of every kept segment by place
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < CHANNELS; c++) begin
        for (int p = 0; p < PLACES; p++) begin
          place_seq[c][p] <= '0;
        end
      end
    end else if (seg_keep) begin
      place_seq[wr_ch][SLOT_W'(wr_seq)] <= wr_seq;
    end
  end

  // Hold credit requests until taken
  a_credit_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   credit_valid && !credit_ready |=> credit_valid)
  else $error("credit request withdrawn before it was sent");

  // Keep the known end within the window
  for (genvar c = 0; c < CHANNELS; c++) begin : g_channel
    a_window :
    assert property (@(posedge clk) disable iff (!rst_n)
                     int'(8'(known[c] - head_seq[c])) <= CHANNEL_SEGMENTS)
    else $error("channel %0d knows of segments beyond its window", c);
  end

  // Deliver a place only as the segment kept in it
  a_place_seq :
  assert property (@(posedge clk) disable iff (!rst_n)
                   start && !start_end |->
                   place_seq[pick][SLOT_W'(head_seq[pick])] == head_seq[pick])
  else
    $error(
        "channel %0d delivers segment %0d from the place of segment %0d",
        $sampled(
            pick
        ),
        $sampled(
            head_seq[pick]
        ),
        $sampled(
            place_seq[pick][SLOT_W'(head_seq[pick])]
        )
    );

  // Continue an open message only with a segment of the same message
  a_continue_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
                   start && !start_end && in_msg[pick] && !pick_first |->
                   pick_msg == lnc_axis_ni_pkg::SLOT_COUNTED ||
                   (open_slot[pick] != lnc_axis_ni_pkg::SLOT_COUNTED &&
                    pick_msg[1:0] == open_slot[pick][1:0]))
  else
    $error(
        "channel %0d continues the message of slot %0d with a segment of slot %0d",
        $sampled(
            pick
        ),
        $sampled(
            open_slot[pick]
        ),
        $sampled(
            pick_msg
        )
    );

  // End a message only at a skip
  a_close_skip :
  assert property (@(posedge clk) disable iff (!rst_n) (close & ~skip) == '0)
  else $error("message ended without a skipped segment");

  // End a quiet channel only with a message open
  a_quiet_open :
  assert property (@(posedge clk) disable iff (!rst_n) (quiet_end & ~in_msg) == '0)
  else $error("quiet end of a channel without an open message");

  // Discard after a tile reset only on a channel that has heard a sender
  a_discard_key :
  assert property (@(posedge clk) disable iff (!rst_n) (discard & ~key_valid) == '0)
  else $error("channel without a sender discards segments that do not start a message");

  c_quiet_end :
  cover property (@(posedge clk) disable iff (!rst_n) quiet_end != '0);

  c_pend :
  cover property (@(posedge clk) disable iff (!rst_n) hdr_pend);

  c_close :
  cover property (@(posedge clk) disable iff (!rst_n) close != '0);

  c_segment_kept :
  cover property (@(posedge clk) disable iff (!rst_n) seg_keep);

endmodule
