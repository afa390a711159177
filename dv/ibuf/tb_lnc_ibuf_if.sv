// Testbench side signals of the slot pool

interface tb_lnc_ibuf_if (
    input logic clk
);
  import lnc_pkg::*;

  logic rst_n;
  port_e route_port;
  logic route_switch;
  logic event_corrected;
  logic event_poisoned;
  logic port_failed;
  logic [NUM_CLASSES*(VC_COUNT_MAX+VC_COUNT_MAX)-1:0] vc_room;

  // Recalled credits taken by the pool
  logic yield_valid;
  logic [VC_W-1:0] yield_vc;
  logic recall_lent;

  // Redirection table of the pool, read when a lent slot is resolved
  logic [NUM_CLASSES*(VC_COUNT_MAX+VC_COUNT_MAX)-1:0][DEPTH_MAX-1:0] entry_on;
  logic [NUM_CLASSES*(VC_COUNT_MAX+VC_COUNT_MAX)-1:0][DEPTH_MAX-1:0][7:0] entry_slot;
endinterface
