// AXI4 port of the NI testbench

interface tb_ni_axi_if #(
    parameter int ID_W   = 8,
    parameter int ADDR_W = 40
) (
    input logic clk
);
  logic              rst_n;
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
  logic [      63:0] wdata;
  logic [       7:0] wstrb;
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
  logic [      63:0] rdata;
  logic [       1:0] rresp;
  logic              rlast;
  logic              rvalid;
  logic              rready;
endinterface
