// Memory build smoke testbench

module tb_lnc_mesh_axi_smoke;
  import lnc_pkg::*;
  import lnc_ni_pkg::*;
  import tb_ni_pkg::*;

  localparam int MESH_PERIOD_PS = 1876;
  localparam longint WATCHDOG_CYCLES = 400000;
  localparam logic [11:0] ADDR_ID = 12'h000;
  localparam logic [11:0] ADDR_NI_TIMEOUT = 12'h020;
  localparam logic [31:0] ID_VALUE = 32'h4C4E_0001;

  logic clk_mesh = 1'b0;
  logic [NT-1:0] clk_tile = '0;
  logic rst_mesh_n = 1'b1;
  logic [NT-1:0] rst_tile_n = '1;
  longint mesh_cycle = 0;
  int count;
  int apb_errors = 0;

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
  logic [NT-1:0][63:0] s_axi_wdata;
  logic [NT-1:0][7:0] s_axi_wstrb;
  logic [NT-1:0] s_axi_wlast;
  logic [NT-1:0] s_axi_wvalid;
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
  logic [NT-1:0] s_axi_rready;
  logic [NT-1:0] s_axi_awready;
  logic [NT-1:0] s_axi_wready;
  logic [NT-1:0][7:0] s_axi_bid;
  logic [NT-1:0][1:0] s_axi_bresp;
  logic [NT-1:0] s_axi_bvalid;
  logic [NT-1:0] s_axi_arready;
  logic [NT-1:0][7:0] s_axi_rid;
  logic [NT-1:0][63:0] s_axi_rdata;
  logic [NT-1:0][1:0] s_axi_rresp;
  logic [NT-1:0] s_axi_rlast;
  logic [NT-1:0] s_axi_rvalid;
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
  logic [NT-1:0][63:0] m_axi_wdata;
  logic [NT-1:0][7:0] m_axi_wstrb;
  logic [NT-1:0] m_axi_wlast;
  logic [NT-1:0] m_axi_wvalid;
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
  logic [NT-1:0] m_axi_rready;
  logic [NT-1:0] m_axi_awready;
  logic [NT-1:0] m_axi_wready;
  logic [NT-1:0][5:0] m_axi_bid;
  logic [NT-1:0][1:0] m_axi_bresp;
  logic [NT-1:0] m_axi_bvalid;
  logic [NT-1:0] m_axi_arready;
  logic [NT-1:0][5:0] m_axi_rid;
  logic [NT-1:0][63:0] m_axi_rdata;
  logic [NT-1:0][1:0] m_axi_rresp;
  logic [NT-1:0] m_axi_rlast;
  logic [NT-1:0] m_axi_rvalid;
  logic [NT-1:0] s_apb_psel;
  logic [NT-1:0] s_apb_penable;
  logic [NT-1:0] s_apb_pwrite;
  logic [NT-1:0][11:0] s_apb_paddr;
  logic [NT-1:0][31:0] s_apb_pwdata;
  logic [NT-1:0][31:0] s_apb_prdata;
  logic [NT-1:0] s_apb_pready;
  logic [NT-1:0] s_apb_pslverr;
  logic [NT-1:0] irq;

  ini_vif_t ini_vifs[NT];
  tgt_vif_t tgt_vifs[NT];
  scoreboard board;
  axi_master masters[NT];
  axi_slave slaves[NT];
  apb_vif_t apb_vifs[NT];
  apb_driver apbs[NT];

  // Clocks
  always #(MESH_PERIOD_PS / 2) clk_mesh = ~clk_mesh;

  for (genvar t = 0; t < NT; t++) begin : g_clock
    initial begin
      #(211 * t + 90);
      forever #(1250 + 5 * t) clk_tile[t] = ~clk_tile[t];
    end
  end

  // Stop a hung run
  always @(posedge clk_mesh) begin
    mesh_cycle++;
    if (mesh_cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog expired after %0d mesh cycles", mesh_cycle);
    end
    if (mesh_cycle % 10000 == 0 && board != null) begin
      $display("[%0d] progress: %0d completed, %0d beats checked", mesh_cycle, board.completed,
               board.checked_beats);
    end
  end

  lnc_mesh_axi #(
      .MESH_X  (MESH_X),
      .MESH_Y  (MESH_Y),
      .FLIT_W  (FLIT_W),
      .ADDR_W  (ADDR_W),
      .TILE_LSB(TILE_LSB)
  ) u_mesh (
      .clk_mesh(clk_mesh),
      .rst_mesh_n(rst_mesh_n),
      .clk_tile(clk_tile),
      .rst_tile_n(rst_tile_n),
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
      .s_axi_wdata(s_axi_wdata),
      .s_axi_wstrb(s_axi_wstrb),
      .s_axi_wlast(s_axi_wlast),
      .s_axi_wvalid(s_axi_wvalid),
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
      .s_axi_rready(s_axi_rready),
      .s_axi_awready(s_axi_awready),
      .s_axi_wready(s_axi_wready),
      .s_axi_bid(s_axi_bid),
      .s_axi_bresp(s_axi_bresp),
      .s_axi_bvalid(s_axi_bvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid(s_axi_rid),
      .s_axi_rdata(s_axi_rdata),
      .s_axi_rresp(s_axi_rresp),
      .s_axi_rlast(s_axi_rlast),
      .s_axi_rvalid(s_axi_rvalid),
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
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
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
      .m_axi_rready(m_axi_rready),
      .m_axi_awready(m_axi_awready),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .irq(irq),
      .fuse_tile_dead('0),
      .fuse_link_dead_h('0),
      .fuse_link_dead_v('0)
  );

  for (genvar t = 0; t < NT; t++) begin : g_tile
    lnc_axi_if #(
        .ID_W  (8),
        .ADDR_W(ADDR_W)
    ) ini ();
    lnc_axi_if #(
        .ID_W  (6),
        .ADDR_W(ADDR_W)
    ) tgt ();

    tb_ni_apb_if apb (.clk(clk_tile[t]));

    assign s_apb_psel[t] = apb.psel;
    assign s_apb_penable[t] = apb.penable;
    assign s_apb_pwrite[t] = apb.pwrite;
    assign s_apb_paddr[t] = apb.paddr;
    assign s_apb_pwdata[t] = apb.pwdata;
    assign apb.prdata = s_apb_prdata[t];
    assign apb.pready = s_apb_pready[t];
    assign apb.pslverr = s_apb_pslverr[t];
    // Drive the tile's slave port from the master agent
    lnc_axi_if_to_flat #(
        .ID_W  (8),
        .ADDR_W(ADDR_W)
    ) u_initiator_port (
        .awid   (s_axi_awid[t]),
        .awaddr (s_axi_awaddr[t]),
        .awlen  (s_axi_awlen[t]),
        .awsize (s_axi_awsize[t]),
        .awburst(s_axi_awburst[t]),
        .awlock (s_axi_awlock[t]),
        .awcache(s_axi_awcache[t]),
        .awprot (s_axi_awprot[t]),
        .awqos  (s_axi_awqos[t]),
        .awvalid(s_axi_awvalid[t]),
        .awready(s_axi_awready[t]),
        .wdata  (s_axi_wdata[t]),
        .wstrb  (s_axi_wstrb[t]),
        .wlast  (s_axi_wlast[t]),
        .wvalid (s_axi_wvalid[t]),
        .wready (s_axi_wready[t]),
        .bid    (s_axi_bid[t]),
        .bresp  (s_axi_bresp[t]),
        .bvalid (s_axi_bvalid[t]),
        .bready (s_axi_bready[t]),
        .arid   (s_axi_arid[t]),
        .araddr (s_axi_araddr[t]),
        .arlen  (s_axi_arlen[t]),
        .arsize (s_axi_arsize[t]),
        .arburst(s_axi_arburst[t]),
        .arlock (s_axi_arlock[t]),
        .arcache(s_axi_arcache[t]),
        .arprot (s_axi_arprot[t]),
        .arqos  (s_axi_arqos[t]),
        .arvalid(s_axi_arvalid[t]),
        .arready(s_axi_arready[t]),
        .rid    (s_axi_rid[t]),
        .rdata  (s_axi_rdata[t]),
        .rresp  (s_axi_rresp[t]),
        .rlast  (s_axi_rlast[t]),
        .rvalid (s_axi_rvalid[t]),
        .rready (s_axi_rready[t]),
        .axi    (ini)
    );

    // Drive the slave agent from the tile's master port
    lnc_axi_flat_to_if #(
        .ID_W  (6),
        .ADDR_W(ADDR_W)
    ) u_target_port (
        .awid   (m_axi_awid[t]),
        .awaddr (m_axi_awaddr[t]),
        .awlen  (m_axi_awlen[t]),
        .awsize (m_axi_awsize[t]),
        .awburst(m_axi_awburst[t]),
        .awlock (m_axi_awlock[t]),
        .awcache(m_axi_awcache[t]),
        .awprot (m_axi_awprot[t]),
        .awqos  (m_axi_awqos[t]),
        .awvalid(m_axi_awvalid[t]),
        .awready(m_axi_awready[t]),
        .wdata  (m_axi_wdata[t]),
        .wstrb  (m_axi_wstrb[t]),
        .wlast  (m_axi_wlast[t]),
        .wvalid (m_axi_wvalid[t]),
        .wready (m_axi_wready[t]),
        .bid    (m_axi_bid[t]),
        .bresp  (m_axi_bresp[t]),
        .bvalid (m_axi_bvalid[t]),
        .bready (m_axi_bready[t]),
        .arid   (m_axi_arid[t]),
        .araddr (m_axi_araddr[t]),
        .arlen  (m_axi_arlen[t]),
        .arsize (m_axi_arsize[t]),
        .arburst(m_axi_arburst[t]),
        .arlock (m_axi_arlock[t]),
        .arcache(m_axi_arcache[t]),
        .arprot (m_axi_arprot[t]),
        .arqos  (m_axi_arqos[t]),
        .arvalid(m_axi_arvalid[t]),
        .arready(m_axi_arready[t]),
        .rid    (m_axi_rid[t]),
        .rdata  (m_axi_rdata[t]),
        .rresp  (m_axi_rresp[t]),
        .rlast  (m_axi_rlast[t]),
        .rvalid (m_axi_rvalid[t]),
        .rready (m_axi_rready[t]),
        .axi    (tgt)
    );

    initial begin
      ini_vifs[t] = ini;
      tgt_vifs[t] = tgt;
      apb_vifs[t] = apb;
    end

    always @(negedge clk_tile[t]) begin
      if (masters[t] != null) begin
        masters[t].sample(!rst_tile_n[t]);
      end
      if (slaves[t] != null) begin
        slaves[t].sample(!rst_tile_n[t]);
      end
    end

    always @(posedge clk_tile[t]) begin
      if (masters[t] != null) begin
        masters[t].drive();
      end
      if (slaves[t] != null) begin
        slaves[t].drive();
      end
    end
  end

  task automatic check_apb(int t, bit write, logic [11:0] addr, logic [31:0] wdata,
                           logic [31:0] expected, bit expect_error);
    bit [31:0] rdata;
    bit error;
    apbs[t].access(write, addr, wdata, rdata, error);
    if (error !== expect_error || (!write && !expect_error && rdata !== expected)) begin
      apb_errors++;
      $error("tile %0d APB %s %h: data %h error %0d, expected %h error %0d", t,
             write ? "write" : "read", addr, rdata, error, expected, expect_error);
    end
  endtask

  // Issue random traffic from one master
  task automatic master_traffic(int master, int per_master);
    int sent;
    ni_txn txn;
    sent = 0;
    while (sent < per_master) begin
      @(posedge clk_mesh);
      if (masters[master].outstanding() < 8) begin
        txn = new();
        txn.write = 1'($urandom_range(1));
        txn.master = master;
        txn.id = 8'($urandom_range(3));
        txn.dst = $urandom_range(NT - 1);
        txn.line = board.claim_line(master, txn.dst, 1'b0);
        if (txn.line >= 0) begin
          txn.addr = line_addr(txn.dst % MESH_X, txn.dst / MESH_X, master, txn.line);
          txn.allowed = ALLOW_OKAY;
          txn.len = 8'($urandom_range(7));
          if (txn.write) begin
            for (int beat = 0; beat <= txn.len; beat++) begin
              txn.data.push_back({$urandom, $urandom});
              txn.strb.push_back(8'hFF);
            end
          end
          masters[master].issue(txn);
          sent++;
        end
      end
    end
  endtask

  initial begin
    longint start;
    if (!$value$plusargs("count=%d", count)) begin
      count = 100;
    end
    $display("test smoke, FLIT_W %0d, %0d x %0d mesh", FLIT_W, MESH_X, MESH_Y);
    board = new();
    #1;
    rst_mesh_n = 1'b0;
    rst_tile_n = '0;
    for (int t = 0; t < NT; t++) begin
      masters[t] = new(ini_vifs[t], board, t);
      slaves[t]  = new(tgt_vifs[t], t);
      apbs[t]    = new(apb_vifs[t]);
    end

    // Check PSLVERR while the mesh domain is in reset
    repeat (10) @(posedge clk_mesh);
    rst_tile_n = '1;
    repeat (20) @(posedge clk_mesh);
    check_apb(0, 1'b0, ADDR_ID, '0, '0, 1'b1);
    $display("[%0d] APB during the mesh reset answered with PSLVERR", mesh_cycle);
    rst_mesh_n = 1'b1;
    repeat (40) @(posedge clk_mesh);

    // Read and write registers of every tile
    for (int t = 0; t < NT; t++) begin
      check_apb(t, 1'b0, ADDR_ID, '0, ID_VALUE, 1'b0);
      check_apb(t, 1'b1, ADDR_NI_TIMEOUT, 32'd3000, '0, 1'b0);
      check_apb(t, 1'b0, ADDR_NI_TIMEOUT, '0, 32'd3000, 1'b0);
    end
    $display("[%0d] registers of %0d tiles checked", mesh_cycle, NT);

    // Run traffic through the routers
    for (int m = 0; m < NT; m++) begin
      automatic int master = m;
      fork
        master_traffic(master, count);
      join_none
    end
    wait fork;
    start = mesh_cycle;
    while (board.open.size() != 0) begin
      @(posedge clk_mesh);
      if (mesh_cycle - start > 50000) begin
        $fatal(1, "%0d transactions still open", board.open.size());
      end
    end
    $display("[%0d] traffic: %0d completed, %0d beats checked", mesh_cycle, board.completed,
             board.checked_beats);
    if (board.errors != 0 || apb_errors != 0) begin
      $fatal(1, "%0d errors", board.errors + apb_errors);
    end
    $display("PASS ni_mesh_smoke");
    $finish;
  end

endmodule
