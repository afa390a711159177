// Memory build with its clocks, resets, fuses and port wiring

  localparam int unsigned MESH_HALF_PERIOD = 938;
  localparam int unsigned TILE_HALF_PERIOD = 1250;

  logic clk_mesh = 1'b0;
  logic rst_mesh_n;
  logic [NT-1:0] clk_tile = '0;
  logic [NT-1:0] rst_tile_n;
  logic [NT-1:0] irq;
  logic [NT-1:0] fuse_tile_dead;
  logic [(MESH_X-1)*MESH_Y-1:0] fuse_link_dead_h;
  logic [MESH_X*(MESH_Y-1)-1:0] fuse_link_dead_v;

  logic [NT-1:0][7:0] s_axi_awid;
  logic [NT-1:0][ADDR_W-1:0] s_axi_awaddr;
  logic [NT-1:0][7:0] s_axi_awlen;
  logic [NT-1:0][2:0] s_axi_awsize;
  logic [NT-1:0][1:0] s_axi_awburst;
  logic [NT-1:0] s_axi_awlock;
  logic [NT-1:0][3:0] s_axi_awcache;
  logic [NT-1:0][2:0] s_axi_awprot;
  logic [NT-1:0][3:0] s_axi_awqos;
  logic [NT-1:0] s_axi_awvalid;
  logic [NT-1:0] s_axi_awready;
  logic [NT-1:0][63:0] s_axi_wdata;
  logic [NT-1:0][7:0] s_axi_wstrb;
  logic [NT-1:0] s_axi_wlast;
  logic [NT-1:0] s_axi_wvalid;
  logic [NT-1:0] s_axi_wready;
  logic [NT-1:0][7:0] s_axi_bid;
  logic [NT-1:0][1:0] s_axi_bresp;
  logic [NT-1:0] s_axi_bvalid;
  logic [NT-1:0] s_axi_bready;
  logic [NT-1:0][7:0] s_axi_arid;
  logic [NT-1:0][ADDR_W-1:0] s_axi_araddr;
  logic [NT-1:0][7:0] s_axi_arlen;
  logic [NT-1:0][2:0] s_axi_arsize;
  logic [NT-1:0][1:0] s_axi_arburst;
  logic [NT-1:0] s_axi_arlock;
  logic [NT-1:0][3:0] s_axi_arcache;
  logic [NT-1:0][2:0] s_axi_arprot;
  logic [NT-1:0][3:0] s_axi_arqos;
  logic [NT-1:0] s_axi_arvalid;
  logic [NT-1:0] s_axi_arready;
  logic [NT-1:0][7:0] s_axi_rid;
  logic [NT-1:0][63:0] s_axi_rdata;
  logic [NT-1:0][1:0] s_axi_rresp;
  logic [NT-1:0] s_axi_rlast;
  logic [NT-1:0] s_axi_rvalid;
  logic [NT-1:0] s_axi_rready;
  logic [NT-1:0][5:0] m_axi_awid;
  logic [NT-1:0][ADDR_W-1:0] m_axi_awaddr;
  logic [NT-1:0][7:0] m_axi_awlen;
  logic [NT-1:0][2:0] m_axi_awsize;
  logic [NT-1:0][1:0] m_axi_awburst;
  logic [NT-1:0] m_axi_awlock;
  logic [NT-1:0][3:0] m_axi_awcache;
  logic [NT-1:0][2:0] m_axi_awprot;
  logic [NT-1:0][3:0] m_axi_awqos;
  logic [NT-1:0] m_axi_awvalid;
  logic [NT-1:0] m_axi_awready;
  logic [NT-1:0][63:0] m_axi_wdata;
  logic [NT-1:0][7:0] m_axi_wstrb;
  logic [NT-1:0] m_axi_wlast;
  logic [NT-1:0] m_axi_wvalid;
  logic [NT-1:0] m_axi_wready;
  logic [NT-1:0][5:0] m_axi_bid;
  logic [NT-1:0][1:0] m_axi_bresp;
  logic [NT-1:0] m_axi_bvalid;
  logic [NT-1:0] m_axi_bready;
  logic [NT-1:0][5:0] m_axi_arid;
  logic [NT-1:0][ADDR_W-1:0] m_axi_araddr;
  logic [NT-1:0][7:0] m_axi_arlen;
  logic [NT-1:0][2:0] m_axi_arsize;
  logic [NT-1:0][1:0] m_axi_arburst;
  logic [NT-1:0] m_axi_arlock;
  logic [NT-1:0][3:0] m_axi_arcache;
  logic [NT-1:0][2:0] m_axi_arprot;
  logic [NT-1:0][3:0] m_axi_arqos;
  logic [NT-1:0] m_axi_arvalid;
  logic [NT-1:0] m_axi_arready;
  logic [NT-1:0][5:0] m_axi_rid;
  logic [NT-1:0][63:0] m_axi_rdata;
  logic [NT-1:0][1:0] m_axi_rresp;
  logic [NT-1:0] m_axi_rlast;
  logic [NT-1:0] m_axi_rvalid;
  logic [NT-1:0] m_axi_rready;
  logic [NT-1:0] s_apb_psel;
  logic [NT-1:0] s_apb_penable;
  logic [NT-1:0] s_apb_pwrite;
  logic [NT-1:0][11:0] s_apb_paddr;
  logic [NT-1:0][31:0] s_apb_pwdata;
  logic [NT-1:0][31:0] s_apb_prdata;
  logic [NT-1:0] s_apb_pready;
  logic [NT-1:0] s_apb_pslverr;

  // Mesh clock near 533 MHz
  always #(MESH_HALF_PERIOD) clk_mesh = ~clk_mesh;

  always @(posedge clk_mesh) tb_clock::mesh_cycle++;

  // Tile clocks at 400 MHz with their own phase and a small offset, so
  // that every crossing sees drifting edges
  // +tile_half_period=<ps> sets another base, such as 938 for the mesh period.
  for (genvar t = 0; t < NT; t++) begin : g_clock
    initial begin
      int unsigned half_period;
      half_period = TILE_HALF_PERIOD;
      void'($value$plusargs("tile_half_period=%d", half_period));
      #($urandom_range(0, 2 * half_period));
      forever #(half_period + (t % 3)) clk_tile[t] = ~clk_tile[t];
    end
  end

  tb_top_mesh_if #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y)
  ) mesh (
      .clk(clk_mesh)
  );

  // Start both domains in reset
  initial mesh.rst_n = 1'b0;

  assign rst_mesh_n = mesh.rst_n;
  assign fuse_tile_dead = mesh.fuse_tile_dead;
  assign fuse_link_dead_h = mesh.fuse_link_dead_h;
  assign fuse_link_dead_v = mesh.fuse_link_dead_v;

  // Join the tile ports to the flat arrays
  tile_vif_t tile_vifs[NT];

  for (genvar t = 0; t < NT; t++) begin : g_tile
    tb_top_tile_if #(.ADDR_W(ADDR_W)) port (
        .clk       (clk_tile[t]),
        .rst_mesh_n(rst_mesh_n)
    );

    initial begin
      port.rst_n = 1'b0;
      tile_vifs[t] = port;
    end

    assign rst_tile_n[t] = port.rst_n;
    assign port.irq = irq[t];
    assign s_axi_awid[t] = port.s_awid;
    assign s_axi_awaddr[t] = port.s_awaddr;
    assign s_axi_awlen[t] = port.s_awlen;
    assign s_axi_awsize[t] = port.s_awsize;
    assign s_axi_awburst[t] = port.s_awburst;
    assign s_axi_awlock[t] = port.s_awlock;
    assign s_axi_awcache[t] = port.s_awcache;
    assign s_axi_awprot[t] = port.s_awprot;
    assign s_axi_awqos[t] = port.s_awqos;
    assign s_axi_awvalid[t] = port.s_awvalid;
    assign port.s_awready = s_axi_awready[t];
    assign s_axi_wdata[t] = port.s_wdata;
    assign s_axi_wstrb[t] = port.s_wstrb;
    assign s_axi_wlast[t] = port.s_wlast;
    assign s_axi_wvalid[t] = port.s_wvalid;
    assign port.s_wready = s_axi_wready[t];
    assign port.s_bid = s_axi_bid[t];
    assign port.s_bresp = s_axi_bresp[t];
    assign port.s_bvalid = s_axi_bvalid[t];
    assign s_axi_bready[t] = port.s_bready;
    assign s_axi_arid[t] = port.s_arid;
    assign s_axi_araddr[t] = port.s_araddr;
    assign s_axi_arlen[t] = port.s_arlen;
    assign s_axi_arsize[t] = port.s_arsize;
    assign s_axi_arburst[t] = port.s_arburst;
    assign s_axi_arlock[t] = port.s_arlock;
    assign s_axi_arcache[t] = port.s_arcache;
    assign s_axi_arprot[t] = port.s_arprot;
    assign s_axi_arqos[t] = port.s_arqos;
    assign s_axi_arvalid[t] = port.s_arvalid;
    assign port.s_arready = s_axi_arready[t];
    assign port.s_rid = s_axi_rid[t];
    assign port.s_rdata = s_axi_rdata[t];
    assign port.s_rresp = s_axi_rresp[t];
    assign port.s_rlast = s_axi_rlast[t];
    assign port.s_rvalid = s_axi_rvalid[t];
    assign s_axi_rready[t] = port.s_rready;
    assign port.m_awid = m_axi_awid[t];
    assign port.m_awaddr = m_axi_awaddr[t];
    assign port.m_awlen = m_axi_awlen[t];
    assign port.m_awsize = m_axi_awsize[t];
    assign port.m_awburst = m_axi_awburst[t];
    assign port.m_awlock = m_axi_awlock[t];
    assign port.m_awcache = m_axi_awcache[t];
    assign port.m_awprot = m_axi_awprot[t];
    assign port.m_awqos = m_axi_awqos[t];
    assign port.m_awvalid = m_axi_awvalid[t];
    assign m_axi_awready[t] = port.m_awready;
    assign port.m_wdata = m_axi_wdata[t];
    assign port.m_wstrb = m_axi_wstrb[t];
    assign port.m_wlast = m_axi_wlast[t];
    assign port.m_wvalid = m_axi_wvalid[t];
    assign m_axi_wready[t] = port.m_wready;
    assign m_axi_bid[t] = port.m_bid;
    assign m_axi_bresp[t] = port.m_bresp;
    assign m_axi_bvalid[t] = port.m_bvalid;
    assign port.m_bready = m_axi_bready[t];
    assign port.m_arid = m_axi_arid[t];
    assign port.m_araddr = m_axi_araddr[t];
    assign port.m_arlen = m_axi_arlen[t];
    assign port.m_arsize = m_axi_arsize[t];
    assign port.m_arburst = m_axi_arburst[t];
    assign port.m_arlock = m_axi_arlock[t];
    assign port.m_arcache = m_axi_arcache[t];
    assign port.m_arprot = m_axi_arprot[t];
    assign port.m_arqos = m_axi_arqos[t];
    assign port.m_arvalid = m_axi_arvalid[t];
    assign m_axi_arready[t] = port.m_arready;
    assign m_axi_rid[t] = port.m_rid;
    assign m_axi_rdata[t] = port.m_rdata;
    assign m_axi_rresp[t] = port.m_rresp;
    assign m_axi_rlast[t] = port.m_rlast;
    assign m_axi_rvalid[t] = port.m_rvalid;
    assign port.m_rready = m_axi_rready[t];
    assign s_apb_psel[t] = port.psel;
    assign s_apb_penable[t] = port.penable;
    assign s_apb_pwrite[t] = port.pwrite;
    assign s_apb_paddr[t] = port.paddr;
    assign s_apb_pwdata[t] = port.pwdata;
    assign port.prdata = s_apb_prdata[t];
    assign port.pready = s_apb_pready[t];
    assign port.pslverr = s_apb_pslverr[t];
  end

  // Name the build parameters by package, since tb_top_bist_pkg declares FLIT_W as well
  lnc_mesh_axi #(
      .MESH_X  (MESH_X),
      .MESH_Y  (MESH_Y),
      .FLIT_W  (tb_top_pkg::FLIT_W),
      .NUM_VC  (tb_top_pkg::NORMAL_VCS),
      .VC_DEPTH(tb_top_pkg::NORMAL_DEPTH),
      .ADDR_W  (ADDR_W),
      .TILE_LSB(TILE_LSB)
  ) dut (
      .clk_mesh        (clk_mesh),
      .rst_mesh_n      (rst_mesh_n),
      .clk_tile        (clk_tile),
      .rst_tile_n      (rst_tile_n),
      .irq             (irq),
      .fuse_tile_dead  (fuse_tile_dead),
      .fuse_link_dead_h(fuse_link_dead_h),
      .fuse_link_dead_v(fuse_link_dead_v),
      .s_axi_awid(s_axi_awid),
      .s_axi_awaddr(s_axi_awaddr),
      .s_axi_awlen(s_axi_awlen),
      .s_axi_awsize(s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awlock(s_axi_awlock),
      .s_axi_awcache(s_axi_awcache),
      .s_axi_awprot(s_axi_awprot),
      .s_axi_awqos(s_axi_awqos),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata(s_axi_wdata),
      .s_axi_wstrb(s_axi_wstrb),
      .s_axi_wlast(s_axi_wlast),
      .s_axi_wvalid(s_axi_wvalid),
      .s_axi_wready(s_axi_wready),
      .s_axi_bid(s_axi_bid),
      .s_axi_bresp(s_axi_bresp),
      .s_axi_bvalid(s_axi_bvalid),
      .s_axi_bready(s_axi_bready),
      .s_axi_arid(s_axi_arid),
      .s_axi_araddr(s_axi_araddr),
      .s_axi_arlen(s_axi_arlen),
      .s_axi_arsize(s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arlock(s_axi_arlock),
      .s_axi_arcache(s_axi_arcache),
      .s_axi_arprot(s_axi_arprot),
      .s_axi_arqos(s_axi_arqos),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid(s_axi_rid),
      .s_axi_rdata(s_axi_rdata),
      .s_axi_rresp(s_axi_rresp),
      .s_axi_rlast(s_axi_rlast),
      .s_axi_rvalid(s_axi_rvalid),
      .s_axi_rready(s_axi_rready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock(m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awqos(m_axi_awqos),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock(m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arqos(m_axi_arqos),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr)
  );

  // Watch VC grants and fault maps, and force link deaths
  // A death is forced on link_ctl[m].force_dead, which the link takes as the
  // fault manager's own request, so both the link and the map follow it. The
  // force stays on until the test disarms it ahead of a mesh reset. Each
  // death is decided a falling edge ahead and latched at the rising edge
  // between, so no decision is written and read at the same edge. The tap of
  // the hierarchical build latches the same decision at the same edge.
  for (genvar y = 0; y < MESH_Y; y++) begin : g_watch_row
    for (genvar x = 0; x < MESH_X; x++) begin : g_watch_column
      for (genvar m = 0; m < 4; m++) begin : g_watch_port
        localparam int T = y * MESH_X + x;
        bit death;

        // Latch the death decided at the last falling edge
        always @(posedge clk_mesh) death <= router_watch::decided(x, y, m);

        always @(negedge clk_mesh) begin
          // Apply or take off the latched death
          if (death && !router_watch::applied[T][m]) begin
            force dut.g_row[y].g_column[x].u_tile.u_core.u_router.link_ctl[m].force_dead = 1'b1;
            router_watch::applied[T][m] = 1;
            router_watch::applied_cycle[T][m] = tb_clock::mesh_cycle;
            if (tb_clock::mesh_cycle != router_watch::force_at[T][m]) begin
              tb_clock::assertion_failed($sformatf("death of tile %0d port %0d forced at cycle %0d, planned %0d", T,
                                                   m, tb_clock::mesh_cycle, router_watch::force_at[T][m]));
            end
          end else if (!death && router_watch::applied[T][m]) begin
            release dut.g_row[y].g_column[x].u_tile.u_core.u_router.link_ctl[m].force_dead;
            router_watch::applied[T][m] = 0;
          end

          // Decide the death for the next falling edge
          router_watch::decide(x, y, m, router_watch::armed[T][m] &&
                               tb_clock::mesh_cycle + 1 >= router_watch::force_at[T][m]);

          // Record grants toward the port and the first cycle it shows dead
          if (router_watch::enabled) begin
            if (dut.g_row[y].g_column[x].u_tile.u_core.u_router.ovc[m+1].va_valid === 1'b1)
              router_watch::granted[T][m].push_back(tb_clock::mesh_cycle);
            if (router_watch::map_dead[T][m] < 0 &&
                dut.g_row[y].g_column[x].u_tile.u_core.u_router.faults.map.own_dead[m] === 1'b1)
              router_watch::map_dead[T][m] = tb_clock::mesh_cycle;
            if (router_watch::link_dead[T][m] < 0 &&
                dut.g_row[y].g_column[x].u_tile.u_core.u_router.link_ctl[m].dead === 1'b1)
              router_watch::link_dead[T][m] = tb_clock::mesh_cycle;
          end
        end
      end
    end
  end
