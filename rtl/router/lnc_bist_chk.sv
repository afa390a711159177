// Slot test engine assertions

module lnc_bist_chk #(
    parameter int unsigned SLOTS   = 58,
    parameter int unsigned SLOT_AW = 6
) (
    input logic clk,
    input logic rst_n,

    input logic               take_valid,
    input logic [SLOT_AW-1:0] take_slot,
    input logic               take_cancel,
    input logic               take_done,
    input logic               return_valid,
    input logic               retire_valid,
    input logic               retire_done,
    input logic               access_valid,
    input logic [SLOT_AW-1:0] access_slot,
    input logic               event_retired,

    input logic [  SLOTS-1:0] retired,
    input logic               current_valid,
    input logic [SLOT_AW-1:0] current_slot,
    input logic               previous_valid,
    input logic [SLOT_AW-1:0] previous_slot
);

  // Count failures for the testbench summary
  int unsigned failures;

  initial failures = 0;

  a_one_command :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {take_valid, return_valid, retire_valid}
  ))
  else begin
    failures++;
    $error("two service requests at once");
  end

  a_take_not_retired :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_valid |-> int'(take_slot) < SLOTS && !retired[take_slot])
  else begin
    failures++;
    $error("take of slot %0d, which the engine retired", take_slot);
  end

  a_take_not_previous :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_valid && previous_valid |-> take_slot != previous_slot)
  else begin
    failures++;
    $error("take of slot %0d, which is still out from the last test", take_slot);
  end

  a_cancel_with_take :
  assert property (@(posedge clk) disable iff (!rst_n) take_cancel |-> take_valid && !take_done
      || take_done)
  else begin
    failures++;
    $error("take cancel without a take");
  end

  // Touch only the two slots out for the test
  a_access_own_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_valid |-> (current_valid && access_slot == current_slot)
        || (previous_valid && access_slot == previous_slot))
  else begin
    failures++;
    $error("raw access of slot %0d, which the engine did not take", access_slot);
  end

  // Keep the requests known, whatever a slot held before its first write
  a_requests_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {take_valid, take_slot, take_cancel, return_valid, retire_valid, access_valid, access_slot}
  ) && !$isunknown(
      {event_retired, retired, current_valid, previous_valid}
  ))
  else begin
    failures++;
    $error("slot test request unknown");
  end

  a_retired_counted :
  assert property (@(posedge clk) disable iff (!rst_n) event_retired |-> $past(
      retire_valid && retire_done
  ))
  else begin
    failures++;
    $error("retirement event without a retirement");
  end

endmodule
