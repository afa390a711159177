// Register access bus

interface lnc_reg_if #(
    parameter int unsigned ADDR_W = 12,
    parameter int unsigned DATA_W = 32
);
  logic              valid;
  logic              write;
  logic [ADDR_W-1:0] addr;
  logic [DATA_W-1:0] wdata;
  logic              ready;
  logic [DATA_W-1:0] rdata;
  logic              error;

  modport master(
      output valid,
      output write,
      output addr,
      output wdata,
      input ready,
      input rdata,
      input error
  );

  modport slave(
      input valid,
      input write,
      input addr,
      input wdata,
      output ready,
      output rdata,
      output error
  );
endinterface
