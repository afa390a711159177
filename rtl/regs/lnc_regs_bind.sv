// Register block checker bind

bind lnc_regs lnc_regs_chk #(
    .ADDR_W(ADDR_W),
    .DATA_W(DATA_W)
) u_regs_chk (
    .clk_tile  (clk_tile),
    .rst_tile_n(rst_tile_n),
    .psel      (s_apb_psel),
    .penable   (s_apb_penable),
    .pwrite    (s_apb_pwrite),
    .paddr     (s_apb_paddr),
    .pwdata    (s_apb_pwdata),
    .prdata    (s_apb_prdata),
    .pready    (s_apb_pready),
    .pslverr   (s_apb_pslverr),
    .irq       (irq),
    .xfer_req  (xfer_req),
    .xfer_write(xfer_write),
    .xfer_addr (xfer_addr),
    .xfer_wdata(xfer_wdata),
    .clk_mesh  (clk_mesh),
    .rst_mesh_n(rst_mesh_n),
    .xfer_ack  (xfer_ack),
    .xfer_rdata(xfer_rdata),
    .xfer_error(xfer_error),
    .bus_valid (reg_bus.valid),
    .bus_ready (reg_bus.ready),
    .bus_write (reg_bus.write),
    .bus_addr  (reg_bus.addr),
    .bus_wdata (reg_bus.wdata),
    .k_distance(cfg_bus.cfg.k_distance)
);
