// AXI4 flat port onto an interface

module lnc_axi_flat_to_if #(
    parameter  int ID_W   = 8,
    parameter  int ADDR_W = 40,
    parameter  int DATA_W = 64,
    localparam int STRB_W = DATA_W / 8
) (
    // Flat port, requests in
    input  logic [  ID_W-1:0] awid,
    input  logic [ADDR_W-1:0] awaddr,
    input  logic [       7:0] awlen,
    input  logic [       2:0] awsize,
    input  logic [       1:0] awburst,
    input  logic              awlock,
    input  logic [       3:0] awcache,
    input  logic [       2:0] awprot,
    input  logic [       3:0] awqos,
    input  logic              awvalid,
    output logic              awready,
    input  logic [DATA_W-1:0] wdata,
    input  logic [STRB_W-1:0] wstrb,
    input  logic              wlast,
    input  logic              wvalid,
    output logic              wready,
    output logic [  ID_W-1:0] bid,
    output logic [       1:0] bresp,
    output logic              bvalid,
    input  logic              bready,
    input  logic [  ID_W-1:0] arid,
    input  logic [ADDR_W-1:0] araddr,
    input  logic [       7:0] arlen,
    input  logic [       2:0] arsize,
    input  logic [       1:0] arburst,
    input  logic              arlock,
    input  logic [       3:0] arcache,
    input  logic [       2:0] arprot,
    input  logic [       3:0] arqos,
    input  logic              arvalid,
    output logic              arready,
    output logic [  ID_W-1:0] rid,
    output logic [DATA_W-1:0] rdata,
    output logic [       1:0] rresp,
    output logic              rlast,
    output logic              rvalid,
    input  logic              rready,

    lnc_axi_if.master axi
);

  // Pass requests in
  assign axi.awid = awid;
  assign axi.awaddr = awaddr;
  assign axi.awlen = awlen;
  assign axi.awsize = awsize;
  assign axi.awburst = awburst;
  assign axi.awlock = awlock;
  assign axi.awcache = awcache;
  assign axi.awprot = awprot;
  assign axi.awqos = awqos;
  assign axi.awvalid = awvalid;
  assign axi.wdata = wdata;
  assign axi.wstrb = wstrb;
  assign axi.wlast = wlast;
  assign axi.wvalid = wvalid;
  assign axi.bready = bready;
  assign axi.arid = arid;
  assign axi.araddr = araddr;
  assign axi.arlen = arlen;
  assign axi.arsize = arsize;
  assign axi.arburst = arburst;
  assign axi.arlock = arlock;
  assign axi.arcache = arcache;
  assign axi.arprot = arprot;
  assign axi.arqos = arqos;
  assign axi.arvalid = arvalid;
  assign axi.rready = rready;

  // Return responses
  assign awready = axi.awready;
  assign wready = axi.wready;
  assign bid = axi.bid;
  assign bresp = axi.bresp;
  assign bvalid = axi.bvalid;
  assign arready = axi.arready;
  assign rid = axi.rid;
  assign rdata = axi.rdata;
  assign rresp = axi.rresp;
  assign rlast = axi.rlast;
  assign rvalid = axi.rvalid;

endmodule
