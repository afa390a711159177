// RAM port checker

module lnc_ram_chk #(
    parameter int DEPTH  = 64,
    parameter int ADDR_W = 6
) (
    input logic              clk,
    input logic              rst_n,
    input logic              wr_en,
    input logic [ADDR_W-1:0] wr_addr,
    input logic              rd_en,
    input logic [ADDR_W-1:0] rd_addr
);

  a_enables_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({wr_en, rd_en}))
  else $error("unknown RAM enable");

  a_write_address_known :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> !$isunknown(wr_addr))
  else $error("unknown write address");

  a_read_address_known :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> !$isunknown(rd_addr))
  else $error("unknown read address");

  a_write_address_range :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> (int'(wr_addr) < DEPTH))
  else $error("write address %0d past depth %0d", wr_addr, DEPTH);

  a_read_address_range :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> (int'(rd_addr) < DEPTH))
  else $error("read address %0d past depth %0d", rd_addr, DEPTH);

endmodule
