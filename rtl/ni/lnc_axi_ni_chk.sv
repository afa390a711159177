// AXI NI port checker

module lnc_axi_ni_chk #(
    parameter int FLIT_W = 256,
    parameter int ADDR_W = 40,
    parameter int NUM_VC = 2,
    parameter int NUM_RVC = 3,
    localparam int ID_W = lnc_ni_pkg::ID_W,
    localparam int SLOT_W = lnc_ni_pkg::TARGET_ID_W
) (
    input logic clk_mesh,
    input logic rst_mesh_n,
    input logic clk_tile,
    input logic rst_tile_n,
    input logic mesh_up,

    // Initiator port
    input logic [  ID_W-1:0] s_axi_awid,
    input logic [ADDR_W-1:0] s_axi_awaddr,
    input logic [       7:0] s_axi_awlen,
    input logic              s_axi_awvalid,
    input logic              s_axi_awready,
    input logic [      63:0] s_axi_wdata,
    input logic [       7:0] s_axi_wstrb,
    input logic              s_axi_wlast,
    input logic              s_axi_wvalid,
    input logic              s_axi_wready,
    input logic [  ID_W-1:0] s_axi_bid,
    input logic [       1:0] s_axi_bresp,
    input logic              s_axi_bvalid,
    input logic              s_axi_bready,
    input logic [  ID_W-1:0] s_axi_arid,
    input logic [ADDR_W-1:0] s_axi_araddr,
    input logic [       7:0] s_axi_arlen,
    input logic              s_axi_arvalid,
    input logic              s_axi_arready,
    input logic [  ID_W-1:0] s_axi_rid,
    input logic [      63:0] s_axi_rdata,
    input logic [       1:0] s_axi_rresp,
    input logic              s_axi_rlast,
    input logic              s_axi_rvalid,
    input logic              s_axi_rready,

    // Target port
    input logic [SLOT_W-1:0] m_axi_awid,
    input logic [ADDR_W-1:0] m_axi_awaddr,
    input logic [       7:0] m_axi_awlen,
    input logic              m_axi_awvalid,
    input logic              m_axi_awready,
    input logic [      63:0] m_axi_wdata,
    input logic [       7:0] m_axi_wstrb,
    input logic              m_axi_wlast,
    input logic              m_axi_wvalid,
    input logic              m_axi_wready,
    input logic              m_axi_bvalid,
    input logic              m_axi_bready,
    input logic [SLOT_W-1:0] m_axi_arid,
    input logic [ADDR_W-1:0] m_axi_araddr,
    input logic [       7:0] m_axi_arlen,
    input logic              m_axi_arvalid,
    input logic              m_axi_arready,
    input logic              m_axi_rvalid,
    input logic              m_axi_rready,

    // Router local port
    input logic                 wrq_valid,
    input logic                 rsp_valid,
    input logic                 inject_valid,
    input lnc_pkg::flit_sb_t    inject_sb,
    input logic                 eject_valid,
    input lnc_pkg::flit_sb_t    eject_sb,
    input lnc_pkg::credit_msg_t eject_credit
);

  import lnc_pkg::*;
  import lnc_ni_pkg::*;

  localparam int NVC = NUM_CLASSES * (NUM_VC + NUM_RVC);
  localparam int OPEN_W = $clog2(NUM_TAGS + 2);

  logic [NVC-1:0] inject_open;
  logic [NVC-1:0] eject_open;

  // Handshakes of every channel
  lnc_vr_chk #(
      .WIDTH(ID_W + ADDR_W + 8)
  ) u_s_aw (
      .clk  (clk_tile),
      .rst_n(rst_tile_n),
      .valid(s_axi_awvalid),
      .ready(s_axi_awready),
      .data ({s_axi_awid, s_axi_awaddr, s_axi_awlen})
  );

  lnc_vr_chk #(
      .WIDTH(64 + 8 + 1)
  ) u_s_w (
      .clk  (clk_tile),
      .rst_n(rst_tile_n),
      .valid(s_axi_wvalid),
      .ready(s_axi_wready),
      .data ({s_axi_wdata, s_axi_wstrb, s_axi_wlast})
  );

  lnc_vr_chk #(
      .WIDTH(ID_W + 2)
  ) u_s_b (
      .clk  (clk_tile),
      .rst_n(rst_tile_n),
      .valid(s_axi_bvalid),
      .ready(s_axi_bready),
      .data ({s_axi_bid, s_axi_bresp})
  );

  lnc_vr_chk #(
      .WIDTH(ID_W + ADDR_W + 8)
  ) u_s_ar (
      .clk  (clk_tile),
      .rst_n(rst_tile_n),
      .valid(s_axi_arvalid),
      .ready(s_axi_arready),
      .data ({s_axi_arid, s_axi_araddr, s_axi_arlen})
  );

  lnc_vr_chk #(
      .WIDTH(ID_W + 64 + 2 + 1)
  ) u_s_r (
      .clk  (clk_tile),
      .rst_n(rst_tile_n),
      .valid(s_axi_rvalid),
      .ready(s_axi_rready),
      .data ({s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast})
  );

  lnc_vr_chk #(
      .WIDTH(SLOT_W + ADDR_W + 8)
  ) u_m_aw (
      .clk  (clk_tile),
      .rst_n(rst_tile_n),
      .valid(m_axi_awvalid),
      .ready(m_axi_awready),
      .data ({m_axi_awid, m_axi_awaddr, m_axi_awlen})
  );

  lnc_vr_chk #(
      .WIDTH(64 + 8 + 1)
  ) u_m_w (
      .clk  (clk_tile),
      .rst_n(rst_tile_n),
      .valid(m_axi_wvalid),
      .ready(m_axi_wready),
      .data ({m_axi_wdata, m_axi_wstrb, m_axi_wlast})
  );

  lnc_vr_chk #(
      .WIDTH(SLOT_W + ADDR_W + 8)
  ) u_m_ar (
      .clk  (clk_tile),
      .rst_n(rst_tile_n),
      .valid(m_axi_arvalid),
      .ready(m_axi_arready),
      .data ({m_axi_arid, m_axi_araddr, m_axi_arlen})
  );

  // Accept nothing while the mesh side is down
  a_s_ready_mesh_down :
  assert property (@(posedge clk_tile) disable iff (!rst_tile_n)
                   !mesh_up |-> !s_axi_awready && !s_axi_wready && !s_axi_arready)
  else
    $error(
        "initiator port ready while the mesh side is down (aw %0d w %0d ar %0d)",
        s_axi_awready,
        s_axi_wready,
        s_axi_arready
    );

  // Keep the transactions open at the initiator port within the tags
  // A transaction is open from its AW or AR handshake to its B handshake or
  // the handshake of its last R beat.
  logic [OPEN_W-1:0] s_open;

  always_ff @(posedge clk_tile) begin
    if (!rst_tile_n) begin
      s_open <= '0;
    end else begin
      s_open <= s_open + OPEN_W'(s_axi_awvalid && s_axi_awready) +
          OPEN_W'(s_axi_arvalid && s_axi_arready) - OPEN_W'(s_axi_bvalid && s_axi_bready) -
          OPEN_W'(s_axi_rvalid && s_axi_rready && s_axi_rlast);
    end
  end

  a_s_open_within_tags :
  assert property (@(posedge clk_tile) disable iff (!rst_tile_n) s_open <= OPEN_W'(NUM_TAGS))
  else $error("%0d transactions open at the initiator port, above %0d tags", s_open, NUM_TAGS);

  a_s_response_open :
  assert property (@(posedge clk_tile) disable iff (!rst_tile_n)
                   OPEN_W'(s_axi_bvalid && s_axi_bready) +
                   OPEN_W'(s_axi_rvalid && s_axi_rready && s_axi_rlast) <= s_open)
  else $error("more responses at the initiator port than transactions open");

  // Start no response while the mesh side is down
  logic r_burst_open;

  always_ff @(posedge clk_tile) begin
    if (!rst_tile_n) begin
      r_burst_open <= 1'b0;
    end else if (s_axi_rvalid && s_axi_rready) begin
      r_burst_open <= !s_axi_rlast;
    end
  end

  a_s_b_mesh_down :
  assert property (@(posedge clk_tile) disable iff (!rst_tile_n)
                   !mesh_up && !(s_axi_bvalid && !s_axi_bready) |=> !s_axi_bvalid || mesh_up)
  else $error("write response raised while the mesh side is down");

  a_s_r_mesh_down :
  assert property (@(posedge clk_tile) disable iff (!rst_tile_n)
                   !mesh_up && !(s_axi_rvalid && !s_axi_rready) && !r_burst_open &&
                   !(s_axi_rvalid && !s_axi_rlast) |=> !s_axi_rvalid || mesh_up)
  else $error("read burst started while the mesh side is down");

  a_m_ready_mesh_down :
  assert property (@(posedge clk_tile) disable iff (!rst_tile_n)
                   !mesh_up |-> !m_axi_bready && !m_axi_rready)
  else $error("target port ready while the mesh side is down");

  a_m_valid_mesh_down :
  assert property (@(posedge clk_tile) disable iff (!rst_tile_n)
                   !mesh_up && !m_axi_awvalid |=> !m_axi_awvalid)
  else $error("write address raised while the mesh side is down");

  // Keep no flit toward the mesh side across a mesh reset
  a_wrq_mesh_down :
  assert property (@(posedge clk_tile) disable iff (!rst_tile_n) !mesh_up |=> !wrq_valid)
  else $error("write request flit kept while the mesh side is down");

  a_rsp_mesh_down :
  assert property (@(posedge clk_tile) disable iff (!rst_tile_n) !mesh_up |=> !rsp_valid)
  else $error("target response flit kept while the mesh side is down");

  a_m_wlast_known :
  assert property (@(posedge clk_tile) disable iff (!rst_tile_n) m_axi_wvalid |-> !$isunknown(
      {m_axi_wlast, m_axi_wstrb}
  ))
  else $error("unknown write data control on the target port");

  // Frame packets on every VC
  always_ff @(posedge clk_mesh) begin
    if (!rst_mesh_n) begin
      inject_open <= '0;
      eject_open  <= '0;
    end else begin
      if (inject_valid) begin
        inject_open[inject_sb.vc] <= !is_tail(inject_sb.kind);
      end
      if (eject_valid) begin
        eject_open[eject_sb.vc] <= !is_tail(eject_sb.kind);
      end
    end
  end

  a_inject_framing :
  assert property (@(posedge clk_mesh) disable iff (!rst_mesh_n) inject_valid |-> (is_head(
      inject_sb.kind
  ) != inject_open[inject_sb.vc]))
  else $error("injected flit kind %0d breaks the packet on VC %0d", inject_sb.kind, inject_sb.vc);

  a_eject_framing :
  assert property (@(posedge clk_mesh) disable iff (!rst_mesh_n) eject_valid |-> (is_head(
      eject_sb.kind
  ) != eject_open[eject_sb.vc]))
  else $error("ejected flit kind %0d breaks the packet on VC %0d", eject_sb.kind, eject_sb.vc);

  a_inject_normal_vc :
  assert property (@(posedge clk_mesh) disable iff (!rst_mesh_n) inject_valid |-> !vc_is_recovery(
      inject_sb.vc, NUM_VC, NUM_RVC
  ) && (int'(inject_sb.vc) < NVC))
  else $error("flit injected on VC %0d, which is not a normal VC", inject_sb.vc);

  a_inject_known :
  assert property (@(posedge clk_mesh) disable iff (!rst_mesh_n) !$isunknown(
      inject_valid
  ) && (!inject_valid || !$isunknown(
      inject_sb
  )))
  else $error("unknown injected flit control");

  a_credit_known :
  assert property (@(posedge clk_mesh) disable iff (!rst_mesh_n) !$isunknown(eject_credit))
  else $error("unknown ejection credit");

  a_credit_return_only :
  assert property (@(posedge clk_mesh) disable iff (!rst_mesh_n)
                   (eject_credit.op == CREDIT_NONE) || (eject_credit.op == CREDIT_RETURN))
  else $error("ejection credit op %0d", eject_credit.op);

endmodule
