// AXI handshakes of one tile for the packet trace

module tb_top_tile_trace (
    input logic                                          clk_tile,
    input logic                                          rst_tile_n,
    input lnc_pkg::coord_t                               tile,
    input logic                                          s_awvalid,
    input logic                                          s_awready,
    input logic            [       lnc_ni_pkg::ID_W-1:0] s_awid,
    input logic            [                       39:0] s_awaddr,
    input logic            [                        7:0] s_awlen,
    input logic                                          s_arvalid,
    input logic                                          s_arready,
    input logic            [       lnc_ni_pkg::ID_W-1:0] s_arid,
    input logic            [                       39:0] s_araddr,
    input logic            [                        7:0] s_arlen,
    input logic                                          s_bvalid,
    input logic                                          s_bready,
    input logic            [       lnc_ni_pkg::ID_W-1:0] s_bid,
    input logic            [                        1:0] s_bresp,
    input logic                                          s_rvalid,
    input logic                                          s_rready,
    input logic                                          s_rlast,
    input logic            [       lnc_ni_pkg::ID_W-1:0] s_rid,
    input logic            [                        1:0] s_rresp,
    input logic                                          m_awvalid,
    input logic                                          m_awready,
    input logic            [lnc_ni_pkg::TARGET_ID_W-1:0] m_awid,
    input logic            [                       39:0] m_awaddr,
    input logic                                          m_arvalid,
    input logic                                          m_arready,
    input logic            [lnc_ni_pkg::TARGET_ID_W-1:0] m_arid,
    input logic            [                       39:0] m_araddr,
    input logic                                          m_bvalid,
    input logic                                          m_bready,
    input logic            [lnc_ni_pkg::TARGET_ID_W-1:0] m_bid,
    input logic                                          m_rvalid,
    input logic                                          m_rready,
    input logic                                          m_rlast,
    input logic            [lnc_ni_pkg::TARGET_ID_W-1:0] m_rid
);
  timeunit 1ps; timeprecision 1ps;

  realtime aw_start = -1;
  realtime ar_start = -1;

  // Write every address handshake and every last response beat, in picoseconds
  // An address handshake also gives the edge at which its valid was first seen.
  always @(posedge clk_tile) begin
    int fd;
    fd = tb_top_trace_pkg::file();
    if (fd != 0 && rst_tile_n === 1'b1) begin
      if (s_awvalid && aw_start < 0) aw_start = $realtime;
      if (s_arvalid && ar_start < 0) ar_start = $realtime;
      if (s_awvalid && s_awready) begin
        $fdisplay(fd, "A %0d %0d %0d saw %0d %h %0d %0d", longint'($realtime), tile.x, tile.y, s_awid, s_awaddr,
                  s_awlen, longint'(aw_start));
        aw_start = -1;
      end
      if (s_arvalid && s_arready) begin
        $fdisplay(fd, "A %0d %0d %0d sar %0d %h %0d %0d", longint'($realtime), tile.x, tile.y, s_arid, s_araddr,
                  s_arlen, longint'(ar_start));
        ar_start = -1;
      end
      if (s_bvalid && s_bready)
        $fdisplay(fd, "A %0d %0d %0d sb %0d %0d", longint'($realtime), tile.x, tile.y, s_bid, s_bresp);
      if (s_rvalid && s_rready && s_rlast)
        $fdisplay(fd, "A %0d %0d %0d sr %0d %0d", longint'($realtime), tile.x, tile.y, s_rid, s_rresp);
      if (m_awvalid && m_awready)
        $fdisplay(fd, "A %0d %0d %0d maw %0d %h", longint'($realtime), tile.x, tile.y, m_awid, m_awaddr);
      if (m_arvalid && m_arready)
        $fdisplay(fd, "A %0d %0d %0d mar %0d %h", longint'($realtime), tile.x, tile.y, m_arid, m_araddr);
      if (m_bvalid && m_bready) $fdisplay(fd, "A %0d %0d %0d mb %0d", longint'($realtime), tile.x, tile.y, m_bid);
      if (m_rvalid && m_rready && m_rlast)
        $fdisplay(fd, "A %0d %0d %0d mr %0d", longint'($realtime), tile.x, tile.y, m_rid);
    end
  end
endmodule
