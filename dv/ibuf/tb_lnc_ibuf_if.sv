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
endinterface
