// Local port tap for the hierarchical Verilator build

package lnc_vl_tap_pkg;
  import "DPI-C" function void lnc_vl_tap_set(
    input int x,
    input int y,
    input int side,
    input bit valid,
    input bit head,
    input longint unsigned data
  );
  import "DPI-C" function bit lnc_vl_tap_valid(
    input int x,
    input int y,
    input int side
  );
  import "DPI-C" function bit lnc_vl_tap_head(
    input int x,
    input int y,
    input int side
  );
  import "DPI-C" function longint unsigned lnc_vl_tap_data(
    input int x,
    input int y,
    input int side
  );
endpackage

module lnc_vl_head_tap (
    input lnc_pkg::coord_t tile,
    input logic inject_valid,
    input logic inject_head,
    input logic [63:0] inject_data,
    input logic eject_valid,
    input logic eject_head,
    input logic [63:0] eject_data
);
  localparam int INJECT = 0;
  localparam int EJECT = 1;

  // Copy both local ports out whenever they change
  // The testbench reads the copy at the falling edge, after the ports have settled.
  always_comb begin
    lnc_vl_tap_pkg::lnc_vl_tap_set(int'(tile.x), int'(tile.y), INJECT, inject_valid, inject_head,
                                   inject_data);
  end

  always_comb begin
    lnc_vl_tap_pkg::lnc_vl_tap_set(int'(tile.x), int'(tile.y), EJECT, eject_valid, eject_head,
                                   eject_data);
  end
endmodule

bind lnc_router lnc_vl_head_tap u_vl_head_tap (
    .tile        (tile),
    .inject_valid(inject.valid),
    .inject_head (inject.sb.kind inside {lnc_pkg::FLIT_HEAD, lnc_pkg::FLIT_SINGLE}),
    .inject_data (inject.data[63:0]),
    .eject_valid (eject.valid),
    .eject_head  (eject.sb.kind inside {lnc_pkg::FLIT_HEAD, lnc_pkg::FLIT_SINGLE}),
    .eject_data  (eject.data[63:0])
);
