// Register block types

package lnc_regs_pkg;

  localparam int unsigned COUNTER_W = 32;
  localparam int unsigned INCREMENT_W = lnc_pkg::NI_EVENT_W;

  typedef logic [COUNTER_W-1:0] counter_t;

  // Counter with a flag that its upper bits are all ones
  typedef struct packed {
    logic     upper_full;
    counter_t value;
  } count_state_t;

  // Add a small step to a saturating counter
  // The upper bits take the carry of the low bits as a choice between their
  // value and its increment, which a prefix AND forms from the register alone.
  // Saturation is decided from the registered flag, because synthesis built an
  // all-ones test of the upper bits as a ripple behind the carry, and that test
  // then chose all 32 bits.
  function automatic count_state_t count_step(count_state_t state, logic [INCREMENT_W-1:0] step);
    localparam int unsigned UPPER_W = COUNTER_W - INCREMENT_W;
    logic         [INCREMENT_W:0] low;
    logic         [  UPPER_W-1:0] upper;
    logic         [  UPPER_W-1:0] ones_below;
    logic                         upper_last;
    count_state_t                 next;
    low = {1'b0, state.value[INCREMENT_W-1:0]} + (INCREMENT_W + 1)'(step);
    upper = state.value[COUNTER_W-1:INCREMENT_W];
    ones_below = {upper[UPPER_W-2:0], 1'b1};
    for (int span = 1; span < UPPER_W; span *= 2) begin
      ones_below &= (ones_below << span) | UPPER_W'((1 << span) - 1);
    end
    upper_last = (upper == {{(UPPER_W - 1) {1'b1}}, 1'b0});

    // Choose the next value by the carry
    if (!low[INCREMENT_W]) begin
      next = '{upper_full: state.upper_full, value: {upper, low[INCREMENT_W-1:0]}};
    end else if (state.upper_full) begin
      next = '{upper_full: 1'b1, value: '1};
    end else begin
      next = '{upper_full: upper_last, value: {upper ^ ones_below, low[INCREMENT_W-1:0]}};
    end
    return next;
  endfunction

endpackage
