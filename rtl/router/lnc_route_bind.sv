// Route checker binds

bind lnc_route lnc_route_chk #(
    .FLIT_W (FLIT_W),
    .NUM_VC (NUM_VC),
    .NUM_RVC(NUM_RVC)
) u_route_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .tile        (tile),
    .in_valid    (in.valid),
    .in_sb       (in.sb),
    .in_data     (in.data),
    .out_valid   (out.valid),
    .out_sb      (out.sb),
    .out_data    (out.data),
    .route_port  (route_port),
    .route_switch(route_switch),
    .arrive_valid(circuit.arrive_valid),
    .link_dead   (link_dead)
);
