// Target exclusive ID pairing checker

module lnc_axi_ni_exclusive_chk #(
    localparam int SLOT_W    = lnc_ni_pkg::TARGET_ID_W,
    localparam int NUM_SLOTS = lnc_ni_pkg::NUM_SLOTS
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 paired,
    input logic                 reserve,
    input logic [   SLOT_W-1:0] reserve_slot,
    input logic                 claim,
    input logic [   SLOT_W-1:0] claim_slot,
    input logic [NUM_SLOTS-1:0] held
);

  // Queue only requests whose slot no thread holds
  a_reserve_free :
  assert property (@(posedge clk) disable iff (!rst_n) reserve |-> !held[reserve_slot])
  else $error("exclusive read queued on held ID %0d", reserve_slot);

  a_claim_free :
  assert property (@(posedge clk) disable iff (!rst_n) claim |-> !held[claim_slot])
  else $error("exclusive write queued on held slot %0d", claim_slot);

  // Queue an exclusive write only with its thread's ID
  a_claim_paired :
  assert property (@(posedge clk) disable iff (!rst_n) claim |-> paired)
  else $error("exclusive write queued without a reserved ID");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({reserve, claim, held}))
  else $error("unknown exclusive pairing state");

endmodule
