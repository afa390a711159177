// Scripted circuit control for the router testbench

package tb_circuit_pkg;
  import lnc_pkg::*;

  localparam int unsigned NVC = NUM_CLASSES * (NUM_VC_DEFAULT + NUM_RVC_DEFAULT);

  // Driven by the test scripts, read by the probe model
  logic [NUM_PORTS-1:0] peek_valid = '0;
  logic [NUM_PORTS-1:0][VC_W-1:0] peek_vc = '0;
  logic [NUM_PORTS-1:0][NVC-1:0] bind_load = '0;
  port_e [NUM_PORTS-1:0][NVC-1:0] bind_port = '0;
  logic [NUM_PORTS-1:0][NVC-1:0][VC_W-1:0] bind_vc = '0;
  logic [NUM_PORTS-1:0][NVC-1:0] hold = '0;
  logic [NUM_PORTS-1:0][NVC-1:0] release_held = '0;
  logic [NUM_PORTS-1:0][NVC-1:0] rewind = '0;
  logic [NUM_PORTS-1:0][NVC-1:0] sink_packet = '0;
  logic [NUM_PORTS-1:0][NVC-1:0] discard = '0;
  logic [NUM_PORTS-1:0] notice_valid = '0;
  logic [NUM_PORTS-1:0][VC_W-1:0] notice_vc = '0;
  port_e [NUM_PORTS-1:0] notice_port = '0;
  head_t [NUM_PORTS-1:0] notice_head = '0;
  logic [NUM_PORTS-1:0] send_valid = '0;
  logic [NUM_PORTS-1:0][VC_W-1:0] send_vc = '0;
  head_t [NUM_PORTS-1:0] send_head = '0;

endpackage
