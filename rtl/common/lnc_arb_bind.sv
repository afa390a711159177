// Arbiter checker binds

bind lnc_rr_arb lnc_arb_chk #(
    .N(N)
) u_arb_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .req    (req),
    .advance(advance),
    .grant  (grant)
);

// Check fairness among the requests of the top class only
bind lnc_prio_rr_arb lnc_arb_chk #(
    .N(N)
) u_arb_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .req    (eligible),
    .advance(advance),
    .grant  (grant)
);
