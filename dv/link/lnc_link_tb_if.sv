// Link testbench side

interface lnc_link_tb_if #(
    parameter  int unsigned FLIT_W = lnc_pkg::FLIT_W_DEFAULT,
    localparam int unsigned LINK_W = lnc_pkg::link_word_w(FLIT_W)
) (
    input logic clk
);
  import lnc_pkg::*;

  logic                     rst_n;
  mesh_cfg_t                cfg;

  // Transmitter side of this link
  logic                     tx_flit_valid;
  flit_sb_t                 tx_flit_sb;
  logic        [FLIT_W-1:0] tx_flit_data;
  credit_msg_t              tx_credit_msg;
  credit_msg_t              tx_answer_msg;
  circ_msg_t                tx_circ_msg;
  logic                     tx_circ_ready;

  // Receiver side of this link
  logic                     rx_flit_valid;
  flit_sb_t                 rx_flit_sb;
  logic        [FLIT_W-1:0] rx_flit_data;
  credit_msg_t              rx_credit_msg;
  circ_msg_t                rx_circ_msg;

  // Status and control
  logic                     dead;
  logic                     tx_ready;
  logic                     crc_error;
  logic                     replay;
  logic                     force_dead;

  // Outgoing wire and its channel faults
  logic                     wire_valid;
  logic        [LINK_W-1:0] wire_word;
  logic        [LINK_W-1:0] flip_mask;
  logic                     drop;
  logic                     cut;
endinterface
