// Mesh-side tag tracker checker

module lnc_axi_ni_tracker_chk #(
    localparam int TAG_W = lnc_pkg::TAG_W,
    localparam int EPOCH_W = lnc_pkg::EPOCH_W,
    localparam int NUM_TAGS = lnc_ni_pkg::NUM_TAGS,
    localparam int GENERATIONS = 1 << EPOCH_W
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   register_valid,
    input logic [      TAG_W-1:0] register_tag,
    input logic [   NUM_TAGS-1:0] valid,
    input logic [   NUM_TAGS-1:0] orphan,
    input logic [    EPOCH_W-1:0] generation    [NUM_TAGS],
    input logic [GENERATIONS-1:0] abandoned     [NUM_TAGS],
    input logic                   accept,
    input logic                   check_match,
    input logic                   late_take
);

  // Open a tag only with a generation that has no answer out
  a_register_fresh :
  assert property (@(posedge clk) disable iff (!rst_n)
                   register_valid |-> !valid[register_tag] && !orphan[register_tag] &&
                   !abandoned[register_tag][generation[register_tag]])
  else
    $error(
        "tag %0d opened with generation %0d, which is in use or abandoned",
        register_tag,
        generation[register_tag]
    );

  // Complete only the open use, and never with a late answer
  a_accept_match :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> check_match && !late_take)
  else $error("response accepted without matching the open use of its tag");

  // Keep an open use out of its tag's abandoned set
  for (genvar t = 0; t < NUM_TAGS; t++) begin : g_tag
    a_open_not_abandoned :
    assert property (@(posedge clk) disable iff (!rst_n) valid[t] |-> !abandoned[t][generation[t]])
    else $error("tag %0d is open with abandoned generation %0d", t, generation[t]);
  end

endmodule
