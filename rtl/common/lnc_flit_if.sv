// Flit channel

interface lnc_flit_if #(
    parameter int unsigned FLIT_W = lnc_pkg::FLIT_W_DEFAULT
);
  import lnc_pkg::*;

  logic                  valid;
  flit_sb_t              sb;
  logic     [FLIT_W-1:0] data;

  modport tx(output valid, output sb, output data);
  modport rx(input valid, input sb, input data);
  modport mon(input valid, input sb, input data);
endinterface
