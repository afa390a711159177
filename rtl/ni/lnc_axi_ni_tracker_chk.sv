// Mesh-side tag tracker checker

module lnc_axi_ni_tracker_chk #(
    localparam int TAG_W = lnc_pkg::TAG_W,
    localparam int EPOCH_W = lnc_pkg::EPOCH_W,
    localparam int NUM_TAGS = lnc_ni_pkg::NUM_TAGS,
    localparam int WINDOW = lnc_ni_pkg::EPOCH_WINDOW
) (
    input logic                clk,
    input logic                rst_n,
    input logic                register_valid,
    input logic [   TAG_W-1:0] register_tag,
    input logic [ EPOCH_W-1:0] register_epoch,
    input logic [ EPOCH_W-1:0] slice,
    input logic [NUM_TAGS-1:0] valid,
    input logic [NUM_TAGS-1:0] orphan,
    input logic [ EPOCH_W-1:0] generation    [NUM_TAGS],
    input logic [  WINDOW-1:0] abandoned     [NUM_TAGS],
    input logic                accept,
    input logic                check_match,
    input logic                late_take
);

  localparam int PLACE_W = $clog2(WINDOW);

  logic [EPOCH_W-1:0] register_offset;

  // Whether an epoch lies in the window and is abandoned for a tag
  function automatic logic is_abandoned(logic [WINDOW-1:0] set, logic [EPOCH_W-1:0] offset);
    return (offset < EPOCH_W'(WINDOW)) && set[offset[PLACE_W-1:0]];
  endfunction

  assign register_offset = register_epoch - slice;

  // Open a tag only with an epoch of the window that has no answer out
  a_register_fresh :
  assert property (@(posedge clk) disable iff (!rst_n)
                   register_valid |-> !valid[register_tag] && !orphan[register_tag] &&
                   (register_offset < EPOCH_W'(WINDOW)) &&
                   !abandoned[register_tag][register_offset[PLACE_W-1:0]])
  else
    $error(
        "tag %0d opened with epoch %0d in slice %0d, which is in use, abandoned or outside the window",
        register_tag,
        register_epoch,
        slice
    );

  // Complete only the open use, and never with a late answer
  a_accept_match :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> check_match && !late_take)
  else $error("response accepted without matching the open use of its tag");

  // Keep an open use out of its tag's abandoned set
  for (genvar t = 0; t < NUM_TAGS; t++) begin : g_tag
    a_open_not_abandoned :
    assert property (@(posedge clk) disable iff (!rst_n)
                     valid[t] |-> !is_abandoned(abandoned[t], generation[t] - slice))
    else $error("tag %0d is open with abandoned epoch %0d", t, generation[t]);
  end

endmodule
