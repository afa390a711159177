// Stream NI tile side through a mesh reset

module lnc_axis_ni_tile #(
    localparam int TID_W = lnc_axis_ni_pkg::TID_W,
    localparam int CHANNEL_IDS = 2 ** TID_W
) (
    input logic clk,
    input logic rst_n,

    // Beats the tile sends, toward the send crossing
    input  logic [TID_W-1:0] s_id,
    input  logic             s_last,
    input  logic             s_valid,
    output logic             s_ready,
    output logic             send_valid,
    input  logic             send_ready,
    input  logic             send_side_up,

    // Beats from the receive crossing, toward the tile
    input  lnc_axis_ni_pkg::out_beat_t recv_beat,
    input  logic                       recv_valid,
    output logic                       recv_ready,
    input  logic                       recv_side_up,
    output lnc_axis_ni_pkg::out_beat_t m_beat,
    output logic                       m_valid,
    input  logic                       m_ready
);

  import lnc_pkg::*;
  import lnc_axis_ni_pkg::*;

  logic [CHANNEL_IDS-1:0] send_open;
  logic [CHANNEL_IDS-1:0] send_cut;
  logic send_drop;
  logic send_take;

  logic [CHANNEL_IDS-1:0] recv_open;
  coord_t recv_source[CHANNEL_IDS];
  logic closing;
  logic [TID_W-1:0] close_id;
  logic out_valid;
  logic out_free;
  logic load_close;
  logic load_recv;

  // Drop the rest of a message cut at the sender
  // A mesh reset loses the beats in the crossing and the segment being
  // filled, so the beats that follow up to TLAST are taken and dropped
  // instead of reaching the receiver as a message of their own.
  assign send_drop = send_cut[s_id];
  assign s_ready = send_drop ? send_side_up : send_ready;
  assign send_valid = s_valid && !send_drop;
  assign send_take = s_valid && s_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      send_open <= '0;
      send_cut  <= '0;
    end else begin
      if (!send_side_up) begin
        send_cut  <= send_cut | send_open;
        send_open <= '0;
      end else if (send_take) begin
        if (send_drop) begin
          send_cut[s_id] <= !s_last;
        end else begin
          send_open[s_id] <= !s_last;
        end
      end
    end
  end

  // Pick the lowest open channel to close
  always_comb begin
    close_id = '0;
    for (int i = CHANNEL_IDS - 1; i >= 0; i--) begin
      if (recv_open[i]) begin
        close_id = TID_W'(i);
      end
    end
  end

  // Close the messages left open by a mesh reset
  // The receive crossing goes down while the mesh side is in reset and its
  // beats are lost, so every message still open on m_axis gets the added
  // TKEEP zero TLAST TUSER beat before the crossing is read again.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      closing <= 1'b0;
    end else if (!recv_side_up && |recv_open) begin
      closing <= 1'b1;
    end else if (recv_open == '0) begin
      closing <= 1'b0;
    end
  end

  // Hold the offered beat until it is taken
  // Gate TVALID with the tile reset, which asserts ahead of the clock edge
  // that clears the register, so no beat is taken while the tile is in reset.
  assign m_valid = out_valid && rst_n;
  assign out_free = !out_valid || m_ready;
  assign load_close = out_free && closing && |recv_open;
  assign load_recv = out_free && !closing && recv_valid;
  assign recv_ready = out_free && !closing;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      recv_open <= '0;
    end else if (out_free) begin
      out_valid <= load_close || load_recv;
      if (load_close) begin
        recv_open[close_id] <= 1'b0;
      end else if (load_recv) begin
        recv_open[recv_beat.id] <= !recv_beat.last;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load_close) begin
      m_beat <= '{
          data: '0,
          keep: '0,
          last: 1'b1,
          user: 1'b1,
          dest: recv_source[close_id],
          id: close_id
      };
    end else if (load_recv) begin
      m_beat <= recv_beat;
      recv_source[recv_beat.id] <= recv_beat.dest;
    end
  end

endmodule
