// Synchronizer input checker

module lnc_axi_ni_sync_chk #(
    parameter int WIDTH = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic [WIDTH-1:0] source,
    input logic [WIDTH-1:0] sync_in
);

  // Feed the synchronizer from a flop of the sending domain
  // A flop holds the decoded value for a whole cycle, so a decode glitch
  // cannot reach the first stage. The check asks for the decoded value of
  // the previous source cycle, which only a flop gives.
  a_sync_in_registered :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> sync_in == $past(source))
  else $error("synchronizer input %h is not the registered source %h", sync_in, $past(source));

endmodule
