// Claim and backoff checker bind

bind lnc_probe_claim lnc_probe_claim_chk #(
    .STEP_WAIT(STEP_WAIT)
) u_probe_claim_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .probe_ttl    (probe_ttl),
    .backoff_limit(backoff_limit),
    .fire         (fire),
    .claim_set    (claim_set),
    .claim_clear  (claim_clear),
    .claim_class  (claim_class),
    .claim_data   (claim_data),
    .claim        (claim),
    .claim_timer  (claim_timer),
    .backoff_seed (backoff_seed)
);
