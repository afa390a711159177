// Top testbench tile ports

interface tb_top_tile_if #(
    parameter int unsigned ADDR_W = 40
) (
    input logic clk,
    input logic rst_mesh_n
);
  logic              rst_n;
  logic              irq;

  // Initiator port, the testbench is the master
  logic [7:0]        s_awid;
  logic [ADDR_W-1:0] s_awaddr;
  logic [7:0]        s_awlen;
  logic [2:0]        s_awsize;
  logic [1:0]        s_awburst;
  logic              s_awlock;
  logic [3:0]        s_awcache;
  logic [2:0]        s_awprot;
  logic [3:0]        s_awqos;
  logic              s_awvalid;
  logic              s_awready;
  logic [63:0]       s_wdata;
  logic [7:0]        s_wstrb;
  logic              s_wlast;
  logic              s_wvalid;
  logic              s_wready;
  logic [7:0]        s_bid;
  logic [1:0]        s_bresp;
  logic              s_bvalid;
  logic              s_bready;
  logic [7:0]        s_arid;
  logic [ADDR_W-1:0] s_araddr;
  logic [7:0]        s_arlen;
  logic [2:0]        s_arsize;
  logic [1:0]        s_arburst;
  logic              s_arlock;
  logic [3:0]        s_arcache;
  logic [2:0]        s_arprot;
  logic [3:0]        s_arqos;
  logic              s_arvalid;
  logic              s_arready;
  logic [7:0]        s_rid;
  logic [63:0]       s_rdata;
  logic [1:0]        s_rresp;
  logic              s_rlast;
  logic              s_rvalid;
  logic              s_rready;

  // Target port, the testbench is the slave
  logic [5:0]        m_awid;
  logic [ADDR_W-1:0] m_awaddr;
  logic [7:0]        m_awlen;
  logic [2:0]        m_awsize;
  logic [1:0]        m_awburst;
  logic              m_awlock;
  logic [3:0]        m_awcache;
  logic [2:0]        m_awprot;
  logic [3:0]        m_awqos;
  logic              m_awvalid;
  logic              m_awready;
  logic [63:0]       m_wdata;
  logic [7:0]        m_wstrb;
  logic              m_wlast;
  logic              m_wvalid;
  logic              m_wready;
  logic [5:0]        m_bid;
  logic [1:0]        m_bresp;
  logic              m_bvalid;
  logic              m_bready;
  logic [5:0]        m_arid;
  logic [ADDR_W-1:0] m_araddr;
  logic [7:0]        m_arlen;
  logic [2:0]        m_arsize;
  logic [1:0]        m_arburst;
  logic              m_arlock;
  logic [3:0]        m_arcache;
  logic [2:0]        m_arprot;
  logic [3:0]        m_arqos;
  logic              m_arvalid;
  logic              m_arready;
  logic [5:0]        m_rid;
  logic [63:0]       m_rdata;
  logic [1:0]        m_rresp;
  logic              m_rlast;
  logic              m_rvalid;
  logic              m_rready;

  // Register port
  logic              psel;
  logic              penable;
  logic              pwrite;
  logic [11:0]       paddr;
  logic [31:0]       pwdata;
  logic [31:0]       prdata;
  logic              pready;
  logic              pslverr;

  // Resets as seen from this tile, with margin for their synchronizers
  logic [3:0]        mesh_reset_age = '0;
  logic [3:0]        tile_reset_age = '0;
  logic              mesh_in_reset;
  logic              tile_in_reset;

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

  // Check that outputs hold VALID and payload until accepted
  property p_stable(logic valid, logic ready, logic [127:0] payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(payload);
  endproperty

  a_s_b_stable : assert property (p_stable(s_bvalid, s_bready, 128'({s_bid, s_bresp})))
  else tb_top_pkg::tb_clock::assertion_failed("s_axi B changed before it was accepted");
  a_s_r_stable : assert property (p_stable(s_rvalid, s_rready, 128'({s_rid, s_rdata, s_rresp, s_rlast})))
  else tb_top_pkg::tb_clock::assertion_failed("s_axi R changed before it was accepted");
  a_m_aw_stable : assert property (p_stable(
      m_awvalid,
      m_awready,
      128'({m_awid, m_awaddr, m_awlen, m_awsize, m_awburst, m_awlock, m_awcache, m_awprot, m_awqos})
  ))
  else tb_top_pkg::tb_clock::assertion_failed("m_axi AW changed before it was accepted");
  a_m_w_stable : assert property (p_stable(m_wvalid, m_wready, 128'({m_wdata, m_wstrb, m_wlast})))
  else tb_top_pkg::tb_clock::assertion_failed("m_axi W changed before it was accepted");
  a_m_ar_stable : assert property (p_stable(
      m_arvalid,
      m_arready,
      128'({m_arid, m_araddr, m_arlen, m_arsize, m_arburst, m_arlock, m_arcache, m_arprot, m_arqos})
  ))
  else tb_top_pkg::tb_clock::assertion_failed("m_axi AR changed before it was accepted");
  a_apb_stable : assert property (@(posedge clk) disable iff (!rst_n) psel && penable && !pready |=> psel)
  else tb_top_pkg::tb_clock::assertion_failed("APB access dropped before PREADY");

  // Check that no port moves while the logic behind it is in reset
  a_s_ready_in_mesh_reset : assert property (@(posedge clk) disable iff (!rst_n)
      mesh_in_reset |-> !s_awready && !s_wready && !s_arready)
  else tb_top_pkg::tb_clock::assertion_failed("s_axi ready while the mesh is in reset");
  a_m_ready_in_mesh_reset : assert property (@(posedge clk) disable iff (!rst_n)
      mesh_in_reset |-> !m_bready && !m_rready)
  else tb_top_pkg::tb_clock::assertion_failed("m_axi BREADY or RREADY while the mesh is in reset");
  a_s_ready_in_tile_reset : assert property (@(posedge clk)
      tile_in_reset |-> !s_awready && !s_wready && !s_arready && !s_bvalid && !s_rvalid)
  else tb_top_pkg::tb_clock::assertion_failed("s_axi ready or valid while the tile is in reset");
  a_m_valid_in_tile_reset : assert property (@(posedge clk)
      tile_in_reset |-> !m_awvalid && !m_wvalid && !m_arvalid && !m_bready && !m_rready)
  else tb_top_pkg::tb_clock::assertion_failed("m_axi valid or ready while the tile is in reset");
  a_irq_in_reset : assert property (@(posedge clk) (tile_in_reset || mesh_in_reset) |-> !irq)
  else tb_top_pkg::tb_clock::assertion_failed("irq high while a domain is in reset");

  // Check for known values out of reset
  a_known : assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({s_awready, s_wready, s_arready, s_bvalid, s_rvalid, m_awvalid, m_wvalid,
                   m_arvalid, m_bready, m_rready, pready, irq}))
  else tb_top_pkg::tb_clock::assertion_failed("control output unknown");
endinterface
