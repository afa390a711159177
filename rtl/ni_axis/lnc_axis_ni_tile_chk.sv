// Stream NI tile side checker

module lnc_axis_ni_tile_chk (
    input logic clk,
    input logic rst_n,
    input lnc_axis_ni_pkg::out_beat_t m_beat,
    input logic m_valid,
    input logic m_ready,
    input logic recv_valid,
    input logic recv_ready
);

  // Keep an offered beat until it is taken
  a_m_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid && !m_ready |=> m_valid)
  else $error("m_axis TVALID dropped before TREADY");

  a_m_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid && !m_ready |=> $stable(m_beat))
  else $error("m_axis payload changed before TREADY");

  // Read the crossing only into a free register
  a_recv_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      recv_valid && recv_ready |-> !m_valid || m_ready)
  else $error("receive crossing read while the output is held");

endmodule
