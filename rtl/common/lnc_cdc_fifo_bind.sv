// Asynchronous FIFO checker bind

bind lnc_cdc_fifo lnc_cdc_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .PTR_W(PTR_W)
) u_cdc_fifo_chk (
    .wr_clk     (wr_clk),
    .wr_rst_n   (wr_rst_n),
    .wr_valid   (wr_valid),
    .wr_ready   (wr_ready),
    .wr_data    (wr_data),
    .wr_side_up (wr_side_up),
    .wr_push    (wr_push),
    .wr_ptr     (wr_ptr),
    .rd_ptr_sync(rd_ptr_sync),
    .rd_clk     (rd_clk),
    .rd_rst_n   (rd_rst_n),
    .rd_valid   (rd_valid),
    .rd_ready   (rd_ready),
    .rd_data    (rd_data),
    .rd_side_up (rd_side_up),
    .rd_pop     (rd_pop),
    .rd_ptr     (rd_ptr),
    .wr_ptr_sync(wr_ptr_sync)
);
