// AXI4 port

interface lnc_axi_if #(
    parameter int unsigned ID_W   = 8,
    parameter int unsigned ADDR_W = 40,
    parameter int unsigned DATA_W = 64
);
  localparam int unsigned STRB_W = DATA_W / 8;

  logic [  ID_W-1:0] awid;
  logic [ADDR_W-1:0] awaddr;
  logic [       7:0] awlen;
  logic [       2:0] awsize;
  logic [       1:0] awburst;
  logic              awlock;
  logic [       3:0] awcache;
  logic [       2:0] awprot;
  logic [       3:0] awqos;
  logic              awvalid;
  logic              awready;
  logic [DATA_W-1:0] wdata;
  logic [STRB_W-1:0] wstrb;
  logic              wlast;
  logic              wvalid;
  logic              wready;
  logic [  ID_W-1:0] bid;
  logic [       1:0] bresp;
  logic              bvalid;
  logic              bready;
  logic [  ID_W-1:0] arid;
  logic [ADDR_W-1:0] araddr;
  logic [       7:0] arlen;
  logic [       2:0] arsize;
  logic [       1:0] arburst;
  logic              arlock;
  logic [       3:0] arcache;
  logic [       2:0] arprot;
  logic [       3:0] arqos;
  logic              arvalid;
  logic              arready;
  logic [  ID_W-1:0] rid;
  logic [DATA_W-1:0] rdata;
  logic [       1:0] rresp;
  logic              rlast;
  logic              rvalid;
  logic              rready;

  modport master(
      output awid,
      output awaddr,
      output awlen,
      output awsize,
      output awburst,
      output awlock,
      output awcache,
      output awprot,
      output awqos,
      output awvalid,
      input awready,
      output wdata,
      output wstrb,
      output wlast,
      output wvalid,
      input wready,
      input bid,
      input bresp,
      input bvalid,
      output bready,
      output arid,
      output araddr,
      output arlen,
      output arsize,
      output arburst,
      output arlock,
      output arcache,
      output arprot,
      output arqos,
      output arvalid,
      input arready,
      input rid,
      input rdata,
      input rresp,
      input rlast,
      input rvalid,
      output rready
  );

  modport slave(
      input awid,
      input awaddr,
      input awlen,
      input awsize,
      input awburst,
      input awlock,
      input awcache,
      input awprot,
      input awqos,
      input awvalid,
      output awready,
      input wdata,
      input wstrb,
      input wlast,
      input wvalid,
      output wready,
      output bid,
      output bresp,
      output bvalid,
      input bready,
      input arid,
      input araddr,
      input arlen,
      input arsize,
      input arburst,
      input arlock,
      input arcache,
      input arprot,
      input arqos,
      input arvalid,
      output arready,
      output rid,
      output rdata,
      output rresp,
      output rlast,
      output rvalid,
      input rready
  );

  modport mon(
      input awid,
      input awaddr,
      input awlen,
      input awsize,
      input awburst,
      input awlock,
      input awcache,
      input awprot,
      input awqos,
      input awvalid,
      input awready,
      input wdata,
      input wstrb,
      input wlast,
      input wvalid,
      input wready,
      input bid,
      input bresp,
      input bvalid,
      input bready,
      input arid,
      input araddr,
      input arlen,
      input arsize,
      input arburst,
      input arlock,
      input arcache,
      input arprot,
      input arqos,
      input arvalid,
      input arready,
      input rid,
      input rdata,
      input rresp,
      input rlast,
      input rvalid,
      input rready
  );
endinterface
