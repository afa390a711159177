// Switch context checker bind

bind lnc_probe_context lnc_probe_context_chk u_probe_context_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .state          (state),
    .front          (front),
    .peek_want      (peek_want),
    .peek_start     (peek_start),
    .bind_request   (bind_request),
    .hold_request   (hold_request),
    .release_request(release_request),
    .rewind_request (rewind_request),
    .sink_request   (sink_request),
    .action_valid   (action_valid),
    .action         (action)
);
