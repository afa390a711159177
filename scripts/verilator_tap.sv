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

  // Router signals the testbench watches, by kind and mesh port
  localparam int WATCH_GRANT = 0;
  localparam int WATCH_MAP_DEAD = 1;
  localparam int WATCH_LINK_DEAD = 2;

  import "DPI-C" function void lnc_vl_tap_watch_set(
    input int x,
    input int y,
    input int kind,
    input int port,
    input bit value
  );
  import "DPI-C" function bit lnc_vl_tap_watch(
    input int x,
    input int y,
    input int kind,
    input int port
  );

  // Link deaths the testbench decides, one falling edge ahead of the force
  import "DPI-C" function void lnc_vl_tap_decide_death(
    input int x,
    input int y,
    input int port,
    input bit value
  );
  import "DPI-C" function bit lnc_vl_tap_decided_death(
    input int x,
    input int y,
    input int port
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

module lnc_vl_router_tap (
    input logic                  clk,
    input lnc_pkg::coord_t       tile,
    input logic            [3:0] grant,
    input logic            [3:0] map_dead,
    input logic            [3:0] link_dead
);
  import lnc_vl_tap_pkg::*;

  for (genvar m = 0; m < 4; m++) begin : g_port
    bit death;
    bit forced;

    // Copy the watched signals out whenever they change
    always_comb begin
      lnc_vl_tap_watch_set(int'(tile.x), int'(tile.y), WATCH_GRANT, m, grant[m]);
    end

    always_comb begin
      lnc_vl_tap_watch_set(int'(tile.x), int'(tile.y), WATCH_MAP_DEAD, m, map_dead[m]);
    end

    always_comb begin
      lnc_vl_tap_watch_set(int'(tile.x), int'(tile.y), WATCH_LINK_DEAD, m, link_dead[m]);
    end

    // Latch the death the testbench decided at the last falling edge
    // The testbench writes the decision only at falling edges, so the read
    // here never meets the write, whatever order Verilator gives the two.
    always @(posedge clk) begin
      death <= lnc_vl_tap_decided_death(int'(tile.x), int'(tile.y), m);
    end

    // Force or release the latched death
    // The force is in place before the next rising edge, as the
    // simulator's force from the testbench is.
    always @(negedge clk) begin
      if (death && !forced) begin
        force lnc_router.link_ctl[m].force_dead = 1'b1;
        forced = 1'b1;
      end else if (!death && forced) begin
        release lnc_router.link_ctl[m].force_dead;
        forced = 1'b0;
      end
    end
  end
endmodule

bind lnc_router lnc_vl_router_tap u_vl_router_tap (
    .clk      (clk),
    .tile     (tile),
    .grant    ({ovc[4].va_valid, ovc[3].va_valid, ovc[2].va_valid, ovc[1].va_valid}),
    .map_dead (faults.map.own_dead),
    .link_dead({link_ctl[3].dead, link_ctl[2].dead, link_ctl[1].dead, link_ctl[0].dead})
);
