// Stream NI port checker

module lnc_axis_ni_chk (
    input logic        clk_tile,
    input logic        rst_tile_n,
    input logic [63:0] m_axis_tdata,
    input logic [ 7:0] m_axis_tkeep,
    input logic        m_axis_tlast,
    input logic [ 7:0] m_axis_tdest,
    input logic [ 3:0] m_axis_tid,
    input logic        m_axis_tuser,
    input logic        m_axis_tvalid,
    input logic        m_axis_tready,
    input logic        s_axis_tvalid,
    input logic        s_axis_tready
);

  // Hold a beat until it is taken
  a_m_held :
  assert property (@(posedge clk_tile) disable iff (!rst_tile_n)
                   m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      {m_axis_tdata, m_axis_tkeep, m_axis_tlast, m_axis_tdest, m_axis_tid, m_axis_tuser}
  ))
  else $error("m_axis beat changed before it was taken");

  // Mark only the last beat of a message
  a_user_last :
  assert property (@(posedge clk_tile) disable iff (!rst_tile_n)
                   m_axis_tvalid && m_axis_tuser |-> m_axis_tlast)
  else $error("TUSER on a beat without TLAST");

  a_known :
  assert property (@(posedge clk_tile) disable iff (!rst_tile_n) !$isunknown(
      {m_axis_tvalid, s_axis_tready}
  ) && (!m_axis_tvalid || !$isunknown(
      {m_axis_tlast, m_axis_tuser, m_axis_tdest, m_axis_tid, m_axis_tkeep}
  )))
  else $error("unknown stream control");

  // Accept no beat without a valid
  a_ready_with_valid :
  cover property (@(posedge clk_tile) disable iff (!rst_tile_n) s_axis_tvalid && s_axis_tready);

endmodule
