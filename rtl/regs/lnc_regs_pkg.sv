// Register block types

package lnc_regs_pkg;

  localparam int unsigned COUNTER_W = 32;
  localparam int unsigned INCREMENT_W = 3;

  typedef logic [COUNTER_W-1:0] counter_t;

  // Add a small step to a counter, with the carry out
  // The upper bits take the carry through a prefix AND of log depth, because
  // synthesis built the plain sum as a ripple about twenty cells deep.
  function automatic logic [COUNTER_W:0] add_step(counter_t value, logic [INCREMENT_W-1:0] step);
    localparam int unsigned UPPER_W = COUNTER_W - INCREMENT_W;
    logic [INCREMENT_W:0] low;
    logic [  UPPER_W-1:0] upper;
    logic [  UPPER_W-1:0] ones_below;
    low = {1'b0, value[INCREMENT_W-1:0]} + (INCREMENT_W + 1)'(step);
    upper = value[COUNTER_W-1:INCREMENT_W];
    ones_below = {upper[UPPER_W-2:0], 1'b1};
    for (int span = 1; span < UPPER_W; span *= 2) begin
      ones_below &= (ones_below << span) | UPPER_W'((1 << span) - 1);
    end
    return {
      low[INCREMENT_W] && (&upper),
      upper ^ (ones_below & {UPPER_W{low[INCREMENT_W]}}),
      low[INCREMENT_W-1:0]
    };
  endfunction

endpackage
