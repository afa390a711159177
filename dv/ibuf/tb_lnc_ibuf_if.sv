// Testbench side signals of the slot pool

interface tb_lnc_ibuf_if (
    input logic clk
);
  import lnc_pkg::*;

  logic  rst_n;
  port_e route_port;
  logic  route_switch;
  logic  event_corrected;
  logic  event_poisoned;
  logic  port_failed;
endinterface
