// Stream top testbench tile ports

interface tb_top_axis_tile_if (
    input logic clk,
    input logic rst_mesh_n
);
  logic        rst_n;
  logic        irq;

  // Send port, the testbench is the master
  logic [63:0] s_tdata;
  logic [ 7:0] s_tkeep;
  logic        s_tlast;
  logic [ 7:0] s_tdest;
  logic [ 3:0] s_tid;
  logic        s_tvalid;
  logic        s_tready;

  // Receive port, the testbench is the slave
  logic [63:0] m_tdata;
  logic [ 7:0] m_tkeep;
  logic        m_tlast;
  logic [ 7:0] m_tdest;
  logic [ 3:0] m_tid;
  logic        m_tuser;
  logic        m_tvalid;
  logic        m_tready;

  // Register port
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;

  // Track each reset as seen from this tile, with margin for its synchronizer
  logic [ 3:0] mesh_reset_age = '0;
  logic [ 3:0] tile_reset_age = '0;
  logic        mesh_in_reset;
  logic        tile_in_reset;

  always @(posedge clk) begin
    if (!rst_mesh_n) begin
      if (mesh_reset_age != 4'hF) mesh_reset_age <= mesh_reset_age + 4'd1;
    end else begin
      mesh_reset_age <= '0;
    end
    if (!rst_n) begin
      if (tile_reset_age != 4'hF) tile_reset_age <= tile_reset_age + 4'd1;
    end else begin
      tile_reset_age <= '0;
    end
  end

  assign mesh_in_reset = !rst_mesh_n && mesh_reset_age >= 4'd4;
  assign tile_in_reset = !rst_n && tile_reset_age >= 4'd4;

  // Check that the receive port holds a beat until it is taken
  a_m_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_tvalid && !m_tready |=> m_tvalid)
  else
    tb_top_axis_pkg::tb_clock::assertion_failed(
        $sformatf("%m: m_axis TVALID dropped before the beat was taken (mesh reset %b)", !rst_mesh_n
        ));
  a_m_beat_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_tvalid && !m_tready ##1 m_tvalid |-> $stable(
      {m_tdata, m_tkeep, m_tlast, m_tdest, m_tid, m_tuser}
  ))
  else
    tb_top_axis_pkg::tb_clock::assertion_failed(
        $sformatf("%m: m_axis beat changed before it was taken (mesh reset %b)", !rst_mesh_n));
  a_apb_stable :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && !pready |=> psel)
  else
    tb_top_axis_pkg::tb_clock::assertion_failed($sformatf("%m: APB access dropped before PREADY"));

  // Check that no port moves while the logic behind it is in reset
  a_s_ready_in_mesh_reset :
  assert property (@(posedge clk) disable iff (!rst_n) mesh_in_reset |-> !s_tready)
  else
    tb_top_axis_pkg::tb_clock::assertion_failed(
        $sformatf("%m: s_axis TREADY high while the mesh is in reset"));
  a_ports_in_tile_reset :
  assert property (@(posedge clk) tile_in_reset |-> !s_tready && !m_tvalid)
  else
    tb_top_axis_pkg::tb_clock::assertion_failed(
        "s_axis TREADY or m_axis TVALID high while the tile is in reset");
  a_irq_in_reset :
  assert property (@(posedge clk) (tile_in_reset || mesh_in_reset) |-> !irq)
  else
    tb_top_axis_pkg::tb_clock::assertion_failed($sformatf("%m: irq high while a domain is in reset"
                                                ));

  // Check for known values out of reset
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {s_tready, m_tvalid, pready, irq}
  ))
  else tb_top_axis_pkg::tb_clock::assertion_failed($sformatf("%m: control output unknown"));
  a_known_beat :
  assert property (@(posedge clk) disable iff (!rst_n) m_tvalid |-> !$isunknown(
      {m_tkeep, m_tlast, m_tdest, m_tid, m_tuser}
  ))
  else
    tb_top_axis_pkg::tb_clock::assertion_failed($sformatf(
                                                "%m: m_axis beat with unknown control fields"));
endinterface
