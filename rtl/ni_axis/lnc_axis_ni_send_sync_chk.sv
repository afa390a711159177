// Stream sender sync checker

module lnc_axis_ni_send_sync_chk #(
    parameter int CHANNELS = 4
) (
    input logic                clk,
    input logic                rst_n,
    input logic                sync_valid,
    input logic                sync_ready,
    input logic [CHANNELS-1:0] unreachable,
    input logic [CHANNELS-1:0] probe_start
);

  // Probe only a marked channel
  a_probe_marked :
  assert property (@(posedge clk) disable iff (!rst_n) (probe_start & ~unreachable) == '0)
  else $error("probe of a channel not marked unreachable");

  c_probe :
  cover property (@(posedge clk) disable iff (!rst_n) probe_start != '0);

  // Hold syncs until taken
  a_sync_held :
  assert property (@(posedge clk) disable iff (!rst_n) sync_valid && !sync_ready |=> sync_valid)
  else $error("sync withdrawn before it was sent");

endmodule
