// RAM checker bind

bind lnc_ram_1r1w lnc_ram_chk #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_ram_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .rd_en  (rd_en),
    .rd_addr(rd_addr)
);
