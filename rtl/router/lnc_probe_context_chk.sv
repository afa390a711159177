// Switch context checker

module lnc_probe_context_chk (
    // A checker reads only the fields and bits that its rules need.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic rst_n,
    input lnc_probe_pkg::context_state_e state,
    input logic front,
    input logic peek_want,
    input logic peek_start,
    input logic bind_request,
    input logic hold_request,
    input logic release_request,
    input logic rewind_request,
    input logic sink_request,
    input logic action_valid,
    input lnc_probe_pkg::action_e action
    /* verilator lint_on UNUSEDSIGNAL */
);
  import lnc_probe_pkg::*;

  // Peek only an idle context's own switching head
  a_peek_start :
  assert property (@(posedge clk) disable iff (!rst_n) peek_start |-> peek_want && front)
  else $error("peek started without a switching head");

  a_peek_idle :
  assert property (@(posedge clk) disable iff (!rst_n) peek_want |-> state == CTX_IDLE)
  else $error("peek requested by a busy context");

  // Outcomes come only to a context with a probe in the pipeline
  a_action_searching :
  assert property (@(posedge clk) disable iff (!rst_n)
      action_valid |-> state inside {CTX_LAUNCH, CTX_SEARCH})
  else $error("outcome %s for a context in state %s", action.name(), state.name());

  // Controls of the VC belong to the states that own the head
  // Hold stays up through a backoff or wait, because the retry needs the held copies
  a_hold_searching :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_request |-> state inside {CTX_LAUNCH, CTX_SEARCH, CTX_BACKOFF, CTX_WAIT})
  else $error("hold outside a search");

  a_release_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_request |-> action_valid && action == ACT_COMPLETE)
  else $error("release without COMPLETE");

  a_rewind_ending :
  assert property (@(posedge clk) disable iff (!rst_n) rewind_request |-> action_valid)
  else $error("rewind without an outcome");

  a_sink_state :
  assert property (@(posedge clk) disable iff (!rst_n) sink_request |-> state == CTX_SINK && front)
  else $error("sink outside the sink state");

  a_bind_front :
  assert property (@(posedge clk) disable iff (!rst_n) bind_request |-> front)
  else $error("bind without the head at the front");

endmodule
