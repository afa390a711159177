// AXI4 interface onto a flat port

module lnc_axi_if_to_flat #(
    parameter  int ID_W   = 8,
    parameter  int ADDR_W = 40,
    parameter  int DATA_W = 64,
    localparam int STRB_W = DATA_W / 8
) (
    // Flat port, requests out
    output logic [  ID_W-1:0] awid,
    output logic [ADDR_W-1:0] awaddr,
    output logic [       7:0] awlen,
    output logic [       2:0] awsize,
    output logic [       1:0] awburst,
    output logic              awlock,
    output logic [       3:0] awcache,
    output logic [       2:0] awprot,
    output logic [       3:0] awqos,
    output logic              awvalid,
    input  logic              awready,
    output logic [DATA_W-1:0] wdata,
    output logic [STRB_W-1:0] wstrb,
    output logic              wlast,
    output logic              wvalid,
    input  logic              wready,
    input  logic [  ID_W-1:0] bid,
    input  logic [       1:0] bresp,
    input  logic              bvalid,
    output logic              bready,
    output logic [  ID_W-1:0] arid,
    output logic [ADDR_W-1:0] araddr,
    output logic [       7:0] arlen,
    output logic [       2:0] arsize,
    output logic [       1:0] arburst,
    output logic              arlock,
    output logic [       3:0] arcache,
    output logic [       2:0] arprot,
    output logic [       3:0] arqos,
    output logic              arvalid,
    input  logic              arready,
    input  logic [  ID_W-1:0] rid,
    input  logic [DATA_W-1:0] rdata,
    input  logic [       1:0] rresp,
    input  logic              rlast,
    input  logic              rvalid,
    output logic              rready,

    lnc_axi_if.slave axi
);

  // Return responses
  assign axi.awready = awready;
  assign axi.wready = wready;
  assign axi.bid = bid;
  assign axi.bresp = bresp;
  assign axi.bvalid = bvalid;
  assign axi.arready = arready;
  assign axi.rid = rid;
  assign axi.rdata = rdata;
  assign axi.rresp = rresp;
  assign axi.rlast = rlast;
  assign axi.rvalid = rvalid;

  // Pass requests out
  assign awid = axi.awid;
  assign awaddr = axi.awaddr;
  assign awlen = axi.awlen;
  assign awsize = axi.awsize;
  assign awburst = axi.awburst;
  assign awlock = axi.awlock;
  assign awcache = axi.awcache;
  assign awprot = axi.awprot;
  assign awqos = axi.awqos;
  assign awvalid = axi.awvalid;
  assign wdata = axi.wdata;
  assign wstrb = axi.wstrb;
  assign wlast = axi.wlast;
  assign wvalid = axi.wvalid;
  assign bready = axi.bready;
  assign arid = axi.arid;
  assign araddr = axi.araddr;
  assign arlen = axi.arlen;
  assign arsize = axi.arsize;
  assign arburst = axi.arburst;
  assign arlock = axi.arlock;
  assign arcache = axi.arcache;
  assign arprot = axi.arprot;
  assign arqos = axi.arqos;
  assign arvalid = axi.arvalid;
  assign rready = axi.rready;

endmodule
