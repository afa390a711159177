// Packet trace of one router

module tb_top_router_trace #(
    parameter int unsigned NVC = 10
) (
    input logic                                                 clk,
    input logic                                                 rst_n,
    input lnc_pkg::coord_t                                      tile,
    input logic               [lnc_pkg::NUM_PORTS-1:0]          write_valid,
    input logic               [lnc_pkg::NUM_PORTS-1:0][    1:0] write_kind,
    input logic               [lnc_pkg::NUM_PORTS-1:0][    3:0] write_vc,
    input logic               [lnc_pkg::NUM_PORTS-1:0][   63:0] write_head,
    input logic               [lnc_pkg::NUM_PORTS-1:0]          write_switch,
    input logic               [                 127:0]          inject_header,
    input logic               [lnc_pkg::NUM_PORTS-1:0]          read_valid,
    input logic               [lnc_pkg::NUM_PORTS-1:0][    1:0] read_kind,
    input logic               [lnc_pkg::NUM_PORTS-1:0][    3:0] read_vc,
    input logic               [lnc_pkg::NUM_PORTS-1:0][   63:0] read_head,
    input logic               [lnc_pkg::NUM_PORTS-1:0]          read_peek,
    input logic               [lnc_pkg::NUM_PORTS-1:0]          read_notice,
    input logic               [lnc_pkg::NUM_PORTS-1:0]          depart_valid,
    input logic               [lnc_pkg::NUM_PORTS-1:0][    1:0] depart_kind,
    input logic               [lnc_pkg::NUM_PORTS-1:0][    3:0] depart_vc,
    input logic               [lnc_pkg::NUM_PORTS-1:0]          depart_poison,
    input logic               [lnc_pkg::NUM_PORTS-1:0][   63:0] depart_head,
    input logic               [lnc_pkg::NUM_PORTS-1:0][NVC-1:0] switch_front,
    input logic               [lnc_pkg::NUM_PORTS-1:0][NVC-1:0] bind_load,
    input logic               [lnc_pkg::NUM_PORTS-1:0][NVC-1:0] release_held,
    input logic               [lnc_pkg::NUM_PORTS-1:0][NVC-1:0] rewind,
    input logic               [lnc_pkg::NUM_PORTS-1:0][NVC-1:0] sink_packet,
    input logic               [lnc_pkg::NUM_PORTS-1:0]          notice_sent,
    input lnc_pkg::circ_msg_t [                   3:0]          rx_msg,
    input lnc_pkg::circ_msg_t [                   3:0]          tx_msg,
    input logic               [                   3:0]          tx_ready
);
  timeunit 1ps; timeprecision 1ps;

  longint cycle = 0;
  realtime last_edge = 0;
  logic [lnc_pkg::NUM_PORTS-1:0][NVC-1:0] front_q = '0;
  bit reset_q = 1;

  // Count mesh cycles as the testbench does
  always @(posedge clk) begin
    cycle <= cycle + 1;
    last_edge <= $realtime;
  end

  // Write every head, circuit control and circuit message of this cycle
  always @(posedge clk) begin
    int fd;
    fd = tb_top_trace_pkg::file();
    if (fd != 0) begin
      // Give the clock once, from the first tile, for the tile-side times
      if (tile == '0 && cycle == 2)
        $fdisplay(fd, "CLOCK %0d %0d", longint'(last_edge), longint'($realtime - last_edge));

      // Mark resets
      if (tile == '0 && (rst_n !== 1'b1) != reset_q) begin
        reset_q = rst_n !== 1'b1;
        $fdisplay(fd, "RST %0d %0d", cycle, reset_q);
      end

      if (rst_n === 1'b1) begin
        for (int p = 0; p < lnc_pkg::NUM_PORTS; p++) begin
          // Heads written into an input VC
          if (write_valid[p] && write_kind[p][0]) begin
            if (p == lnc_pkg::PORT_LOCAL) begin
              $fdisplay(fd, "W %0d %0d %0d %0d %0d %0d %h %h", cycle, tile.x, tile.y, p, write_vc[p], write_switch[p],
                        write_head[p], inject_header);
            end else begin
              $fdisplay(fd, "W %0d %0d %0d %0d %0d %0d %h", cycle, tile.x, tile.y, p, write_vc[p], write_switch[p],
                        write_head[p]);
            end
          end

          // Heads read out of an input VC, peeks and notices marked
          if (read_valid[p] && read_kind[p][0]) begin
            $fdisplay(fd, "R %0d %0d %0d %0d %0d %0d %h", cycle, tile.x, tile.y, p, read_vc[p], {
                      read_notice[p], read_peek[p]}, read_head[p]);
          end

          // Heads and probes leaving on an output
          if (depart_valid[p] && depart_kind[p][0]) begin
            $fdisplay(fd, "D %0d %0d %0d %0d %0d %0d %h", cycle, tile.x, tile.y, p, depart_vc[p], depart_poison[p],
                      depart_head[p]);
          end

          // Switching fronts as they change
          if (switch_front[p] != front_q[p]) begin
            $fdisplay(fd, "F %0d %0d %0d %0d %h", cycle, tile.x, tile.y, p, switch_front[p]);
            front_q[p] = switch_front[p];
          end

          // Circuit controls of the switch router
          if (bind_load[p] != 0 || release_held[p] != 0 || rewind[p] != 0 || sink_packet[p] != 0 || notice_sent[p]) begin
            $fdisplay(fd, "V %0d %0d %0d %0d %h %h %h %h %0d", cycle, tile.x, tile.y, p, bind_load[p], release_held[p],
                      rewind[p], sink_packet[p], notice_sent[p]);
          end
        end

        // Circuit messages on the links
        for (int m = 0; m < 4; m++) begin
          if (rx_msg[m].op != lnc_pkg::CIRC_NONE) begin
            $fdisplay(fd, "C %0d %0d %0d %0d rx %0d %0d %h %0d %h", cycle, tile.x, tile.y, m + 1, rx_msg[m].op,
                      rx_msg[m].vc, rx_msg[m].cause, rx_msg[m].cut, rx_msg[m].info);
          end
          if (tx_msg[m].op != lnc_pkg::CIRC_NONE && tx_ready[m]) begin
            $fdisplay(fd, "C %0d %0d %0d %0d tx %0d %0d %h %0d %h", cycle, tile.x, tile.y, m + 1, tx_msg[m].op,
                      tx_msg[m].vc, tx_msg[m].cause, tx_msg[m].cut, tx_msg[m].info);
          end
        end
      end
    end
  end
endmodule
