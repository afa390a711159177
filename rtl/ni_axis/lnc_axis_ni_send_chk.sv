// Stream sender checker

module lnc_axis_ni_send_chk #(
    parameter int CHANNELS = 4,
    parameter int CHANNEL_SEGMENTS = 4,
    parameter int SEGMENT_FLITS = 4
) (
    input logic                clk,
    input logic                rst_n,
    input logic                beat_valid,
    input logic                beat_ready,
    input logic                desc_push,
    input logic                desc_in_ready,
    input logic                desc_valid,
    input logic                desc_ready,
    input logic [         7:0] seq          [CHANNELS],
    input logic [         7:0] acked        [CHANNELS],
    input logic                take_seg,
    input logic                open,
    input logic [         3:0] open_channel,
    input logic [CHANNELS-1:0] unreachable,
    input logic                restarting,
    input logic                act_open,
    input logic [         4:0] open_units,
    input logic                front_marked,
    input logic                act_retry,
    input logic                slot_assign,
    input logic                slot_free,
    input logic [         3:0] close_channel,
    input logic                close_first,
    input logic [         2:0] close_slot
);
  import lnc_axis_ni_pkg::*;

  logic [2:0] message_slot[CHANNELS];

  // Record the slot given to each channel's message
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < CHANNELS; c++) message_slot[c] <= SLOT_COUNTED;
    end else if (desc_push && close_first) begin
      message_slot[close_channel] <= slot_assign ? close_slot : SLOT_COUNTED;
    end
  end

  // Name a message by one slot in every segment
  // A later segment of a message with a slot repeats that slot, unless the
  // channel was marked before the segment closed.
  a_segment_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
                   desc_push && !close_first && close_slot != SLOT_COUNTED |->
                   close_slot == message_slot[close_channel])
  else
    $error("segment of channel %0d names slot %0d, its message took slot %0d", $sampled(close_channel),
           $sampled(close_slot), $sampled(message_slot[close_channel]));

  // Push only into queues with room
  a_desc_room :
  assert property (@(posedge clk) disable iff (!rst_n) desc_push |-> desc_in_ready)
  else $error("segment closed into a full queue");

  // Take beats only when offered
  a_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) beat_ready |-> beat_valid)
  else $error("beat taken without a valid");

  // Fill only an open segment
  a_take_open :
  assert property (@(posedge clk) disable iff (!rst_n) take_seg |-> open || act_open)
  else $error("beat added to no segment");

  a_units :
  assert property (@(posedge clk) disable iff (!rst_n) open |-> int'(open_units) <= SEGMENT_FLITS)
  else $error("segment holds more units than SEGMENT_FLITS");

  // Keep within the end-to-end credits
  // The open segment is counted in seq before it has a credit. A channel
  // marked unreachable, or a sender restarting after a tile reset, may close
  // it without one. The exemptions are sampled with the counts, because they
  // end in the cycle in which the counts restart.
  for (genvar c = 0; c < CHANNELS; c++) begin : g_channel
    a_credits :
    assert property (@(posedge clk) disable iff (!rst_n)
                     !unreachable[c] && !restarting |->
                     int'(8'(seq[c] - acked[c])) - int'(open && open_channel == 4'(c)) <=
                     CHANNEL_SEGMENTS)
    else $error("channel %0d has more segments out than credits", c);
  end

  // Hold offers until taken
  a_desc_held :
  assert property (@(posedge clk) disable iff (!rst_n) desc_valid && !desc_ready |=> desc_valid)
  else $error("segment withdrawn before it was sent");

  // Take the beats of a marked channel at once
  a_marked_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
                   beat_valid && front_marked && !open && !restarting |-> beat_ready || act_retry)
  else $error("beat of a channel marked unreachable waits at the front");

  // Give a slot only when its last message has no segment out
  a_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) slot_assign |-> slot_free)
  else $error("message slot taken while its last message has segments out");

endmodule
