// Buffer test acceptance testbench of the memory build

module tb_top_bist;
  timeunit 1ps;
  timeprecision 1ps;

  import tb_top_pkg::*;
  import tb_top_agent_pkg::*;
  import tb_top_test_pkg::*;
  import tb_top_bist_pkg::*;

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
  for (genvar t = 0; t < NT; t++) begin : g_clock
    initial begin
      #($urandom_range(0, 2 * TILE_HALF_PERIOD));
      forever #(TILE_HALF_PERIOD + (t % 3)) clk_tile[t] = ~clk_tile[t];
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

  lnc_mesh_axi #(
      .MESH_X  (MESH_X),
      .MESH_Y  (MESH_Y),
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

`define TB_BIST_ROUTER(y, x) dut.g_row[y].g_column[x].u_tile.u_router
`define TB_BIST_IBUF(y, x, p) `TB_BIST_ROUTER(y, x).g_input[p].u_ibuf

  // Apply the slot faults of every input pool
  // Each faulty cell is set again at every falling edge of the mesh clock.
  // The pool reads its RAM and its slot sideband at rising edges only, so
  // every read sees the faulty value, as with a force of the cell.
  for (genvar y = 0; y < MESH_Y; y++) begin : g_fault_row
    for (genvar x = 0; x < MESH_X; x++) begin : g_fault_column
      for (genvar p = 0; p < PORTS; p++) begin : g_fault_port
        localparam int unsigned TILE = y * MESH_X + x;
        localparam int unsigned SLOTS = lnc_ibuf_pkg::pool_slot_count(
            NUM_VC, NUM_RVC, VC_DEPTH, RVC_DEPTH, p == 0
        );

        for (genvar k = 0; k < SLICES; k++) begin : g_slice
          // Fill the macro with power-up contents
          initial begin
            #1;
            if (!$test$plusargs("no_ram_fill")) begin
              for (int s = 0; s < MACRO_WORDS; s++) begin
                `TB_BIST_IBUF(y, x, p).u_ram.g_macros.g_bank[0].g_slice[k].u_macro.memory[s] =
                    {$urandom(), $urandom()};
              end
            end
          end

          always @(negedge clk_mesh) begin
            if (fault_table::ram_count[TILE][p] != 0) begin
              for (int i = 0; i < fault_table::ram[TILE][p].size(); i++) begin
                slot_fault fault;
                logic current;
                logic aggressor;
                logic value;
                fault = fault_table::ram[TILE][p][i];
                if (fault.bit_index / MACRO_BITS == k) begin
                  current = `TB_BIST_IBUF(y, x, p).u_ram.g_macros.g_bank[0].g_slice[k].u_macro.memory[
                      fault.slot][fault.bit_index%MACRO_BITS];
                  aggressor = 1'bx;
                  if (fault.kind == COUPLING) begin
                    aggressor = `TB_BIST_IBUF(y, x, p).u_ram.g_macros.g_bank[0].g_slice[k].u_macro.memory[
                        fault.aggressor][fault.aggressor_bit%MACRO_BITS];
                  end
                  value = fault.next_value(current, aggressor);
                  if (value !== current) begin
                    `TB_BIST_IBUF(y, x, p).u_ram.g_macros.g_bank[0].g_slice[k].u_macro.memory[
                        fault.slot][fault.bit_index%MACRO_BITS] = value;
                  end
                end
              end
            end
          end
        end

        always @(negedge clk_mesh) begin
          if (fault_table::side_count[TILE][p] != 0) begin
            for (int i = 0; i < fault_table::side[TILE][p].size(); i++) begin
              slot_fault fault;
              logic current;
              logic value;
              fault = fault_table::side[TILE][p][i];
              current = `TB_BIST_IBUF(y, x, p).side_q[fault.slot][fault.bit_index];
              value = fault.next_value(current, 1'bx);
              if (value !== current) `TB_BIST_IBUF(y, x, p).side_q[fault.slot][fault.bit_index] = value;
            end
          end
        end

        // Fill the slot sideband with power-up contents
        // The sideband flops hold data and are not reset. A slot test reads and
        // writes back a sideband that was never written, so unknown bits would
        // reach its compare in simulation only.
        initial begin
          if (SLOTS > MACRO_WORDS) $fatal(1, "pool of %0d slots spans two macro banks", SLOTS);
          #1;
          if (!$test$plusargs("no_ram_fill")) begin
            for (int s = 0; s < SLOTS; s++) `TB_BIST_IBUF(y, x, p).side_q[s] = SIDE_W'($urandom());
          end
        end
      end
    end
  end

  // Check the credit invariant of every link in both directions
  // The taps are those of the credit checker of dv/checkers, which binds to
  // the router mesh testbench only.
  for (genvar y = 0; y < MESH_Y; y++) begin : g_credit_row
    for (genvar x = 0; x < MESH_X; x++) begin : g_credit_column
      for (genvar m = 0; m < lnc_pkg::NUM_MESH_PORTS; m++) begin : g_link
        localparam int NEIGHBOR_X = (m == 1) ? x + 1 : (m == 3) ? x - 1 : x;
        localparam int NEIGHBOR_Y = (m == 0) ? y - 1 : (m == 2) ? y + 1 : y;
        localparam int OUT_PORT = m + 1;
        localparam int IN_PORT = (m + 2) % lnc_pkg::NUM_MESH_PORTS + 1;

        if (NEIGHBOR_X >= 0 && NEIGHBOR_X < MESH_X && NEIGHBOR_Y >= 0 && NEIGHBOR_Y < MESH_Y) begin : g_neighbor
          logic [NVC-1:0] granted;
          logic [NVC-1:0] returned;
          logic [NVC-1:0] grown;

          for (genvar v = 0; v < NVC; v++) begin : g_vc
            assign granted[v] = `TB_BIST_ROUTER(y, x).u_xbar.g_out[OUT_PORT].u_out.g_vc[v].granted;
            assign returned[v] = `TB_BIST_ROUTER(y, x).u_xbar.g_out[OUT_PORT].u_out.g_vc[v].returned;
            assign grown[v] = `TB_BIST_ROUTER(y, x).u_xbar.g_out[OUT_PORT].u_out.g_vc[v].grow;
          end

          lnc_credit_link_chk #(
              .NVC (NVC),
              .LINK($sformatf("link (%0d,%0d) port %0d", x, y, OUT_PORT))
          ) u_credit_chk (
              .clk     (clk_mesh),
              .rst_n   (rst_mesh_n),
              .enable  (!`TB_BIST_ROUTER(y, x).link_dead[m] && !`TB_BIST_ROUTER(NEIGHBOR_Y, NEIGHBOR_X).link_dead[(m+2)%4]),
              .granted (granted),
              .returned(returned),
              .grown   (grown),
              .counter (`TB_BIST_ROUTER(y, x).u_xbar.g_out[OUT_PORT].u_out.counter),
              .written (`TB_BIST_ROUTER(NEIGHBOR_Y, NEIGHBOR_X).g_input[IN_PORT].u_ibuf.write_valid),
              .occupied(`TB_BIST_ROUTER(NEIGHBOR_Y, NEIGHBOR_X).g_input[IN_PORT].u_ibuf.count),
              .depth   (`TB_BIST_ROUTER(NEIGHBOR_Y, NEIGHBOR_X).g_input[IN_PORT].u_ibuf.depth),
              .message (`TB_BIST_ROUTER(NEIGHBOR_Y, NEIGHBOR_X).g_input[IN_PORT].u_ibuf.credit_msg)
          );
        end
      end
    end
  end

  // Check that the local port of every router stays known
  // The buffer test sends SHRINK and GROW to the NI as well as to the
  // neighbors, so an unknown credit message here is its first symptom.
  for (genvar y = 0; y < MESH_Y; y++) begin : g_known_row
    for (genvar x = 0; x < MESH_X; x++) begin : g_known_column
      bit reported = 0;

      always @(posedge clk_mesh) begin
        if (rst_mesh_n === 1'b1 && !reported) begin
          if ($isunknown(dut.g_row[y].g_column[x].u_tile.inject_credit.msg) ||
              $isunknown(dut.g_row[y].g_column[x].u_tile.eject.valid) ||
              (dut.g_row[y].g_column[x].u_tile.eject.valid === 1'b1 &&
               $isunknown(dut.g_row[y].g_column[x].u_tile.eject.sb))) begin
            reported = 1;
            tb_clock::assertion_failed($sformatf(
                "tile %0d local port unknown: inject credit %p, eject valid %b sideband %p", y * MESH_X + x,
                dut.g_row[y].g_column[x].u_tile.inject_credit.msg, dut.g_row[y].g_column[x].u_tile.eject.valid,
                dut.g_row[y].g_column[x].u_tile.eject.sb));
          end
        end
      end
    end
  end

  // Trace the service commands of one pool
  // Give +trace_pool=T,P to print every take, return, retire and raw write
  // of input port P of tile T.
  int trace_tile = -1;
  int trace_port = -1;

  initial begin
    string text;
    if ($value$plusargs("trace_pool=%s", text)) void'($sscanf(text, "%d,%d", trace_tile, trace_port));
  end

  for (genvar y = 0; y < MESH_Y; y++) begin : g_trace_row
    for (genvar x = 0; x < MESH_X; x++) begin : g_trace_column
      for (genvar p = 0; p < PORTS; p++) begin : g_trace_port
        logic [2:0] requests_q = '0;

        always @(posedge clk_mesh) begin
          if (trace_tile == y * MESH_X + x && trace_port == p && rst_mesh_n === 1'b1) begin
            if ({`TB_BIST_IBUF(y, x, p).bist.take_valid, `TB_BIST_IBUF(y, x, p).bist.return_valid,
                 `TB_BIST_IBUF(y, x, p).bist.retire_valid} & ~requests_q)
              $display("[%0d] pool trace: request take %b slot %0d, return %b slot %0d, retire %b slot %0d, spares free %0d",
                       tb_clock::mesh_cycle, `TB_BIST_IBUF(y, x, p).bist.take_valid,
                       `TB_BIST_IBUF(y, x, p).bist.take_slot, `TB_BIST_IBUF(y, x, p).bist.return_valid,
                       `TB_BIST_IBUF(y, x, p).bist.return_slot, `TB_BIST_IBUF(y, x, p).bist.retire_valid,
                       `TB_BIST_IBUF(y, x, p).bist.retire_slot, `TB_BIST_IBUF(y, x, p).bist.spares_free);
            requests_q <= {`TB_BIST_IBUF(y, x, p).bist.take_valid, `TB_BIST_IBUF(y, x, p).bist.return_valid,
                           `TB_BIST_IBUF(y, x, p).bist.retire_valid};
            if (`TB_BIST_IBUF(y, x, p).bist.take_valid && `TB_BIST_IBUF(y, x, p).bist.take_done)
              $display("[%0d] pool trace: take slot %0d", tb_clock::mesh_cycle, `TB_BIST_IBUF(y, x, p).bist.take_slot);
            if (`TB_BIST_IBUF(y, x, p).bist.return_valid && `TB_BIST_IBUF(y, x, p).bist.return_done)
              $display("[%0d] pool trace: return slot %0d", tb_clock::mesh_cycle, `TB_BIST_IBUF(y, x, p).bist.return_slot);
            if (`TB_BIST_IBUF(y, x, p).bist.retire_valid && `TB_BIST_IBUF(y, x, p).bist.retire_done)
              $display("[%0d] pool trace: retire slot %0d", tb_clock::mesh_cycle, `TB_BIST_IBUF(y, x, p).bist.retire_slot);
            if (`TB_BIST_IBUF(y, x, p).bist.access_valid && `TB_BIST_IBUF(y, x, p).bist.access_ready)
              $display("[%0d] pool trace: raw %s slot %0d", tb_clock::mesh_cycle,
                       `TB_BIST_IBUF(y, x, p).bist.access_write ? "write" : "read", `TB_BIST_IBUF(y, x, p).bist.access_slot);
          end
        end
      end
    end
  end

  // Log retirements and failures at the router ports
  for (genvar y = 0; y < MESH_Y; y++) begin : g_log_row
    for (genvar x = 0; x < MESH_X; x++) begin : g_log_column
      always @(posedge clk_mesh) begin
        if (rst_mesh_n === 1'b1) begin
          for (int p = 0; p < PORTS; p++) begin
            if (dut.g_row[y].g_column[x].u_tile.u_router.events.slot_retired[p] === 1'b1)
              pool_log::slot_retired(y * MESH_X + x, p);
            if (dut.g_row[y].g_column[x].u_tile.u_router.slot_port_failed[p] === 1'b1)
              pool_log::port_failed(y * MESH_X + x, p);
          end
        end
      end
    end
  end

  // Watch for a tail flit that waits at the front of a VC of one tile
  for (genvar p = 0; p < PORTS; p++) begin : g_tail_port
    for (genvar v = 0; v < NVC; v++) begin : g_tail_vc
      if (p != 0 || !lnc_pkg::vc_is_recovery(lnc_pkg::VC_W'(v), NUM_VC, NUM_RVC)) begin : g_watch
        int last_slot = -1;

        always @(negedge clk_mesh) begin
          int slot;
          if (tail_watch::armed && !tail_watch::found) begin
            slot = -1;
            if (`TB_BIST_IBUF(TAIL_TILE / MESH_X, TAIL_TILE % MESH_X, p).ivc.front_valid[v] === 1'b1 &&
                `TB_BIST_IBUF(TAIL_TILE / MESH_X, TAIL_TILE % MESH_X, p).ivc.front_kind[v] === lnc_pkg::FLIT_TAIL) begin
              slot = int'(`TB_BIST_IBUF(TAIL_TILE / MESH_X, TAIL_TILE % MESH_X, p).g_vc[v].g_ring.u_vc.front_slot_q);
            end
            if (slot >= 0 && slot == last_slot) tail_watch::seen(p, v, slot);
            last_slot = slot;
          end
        end
      end
    end
  end

  // Run the selected test
  initial begin
    string name;
    string run_name;
    top_env env;
    bist_tests tests;
    int unsigned value;
    if (!$value$plusargs("test=%s", name)) name = "bist_detect";
    if (!$value$plusargs("name=%s", run_name)) run_name = name;
    if ($value$plusargs("window=%d", value)) top_config::window = value;
    $display("test %s on a %0d x %0d mesh", name, MESH_X, MESH_Y);
    #1;
    env = new(name, tile_vifs, mesh);
    tests = new(env);
    tests.run();
    if (env.scoreboard.errors + tb_clock::assertion_errors != 0) begin
      $display("FAIL %s", run_name);
      $fatal(1, "%s: %0d errors, %0d assertion failures", run_name, env.scoreboard.errors,
             tb_clock::assertion_errors);
    end
    $display("PASS %s", run_name);
    $finish;
  end

endmodule

`undef TB_BIST_IBUF
`undef TB_BIST_ROUTER
