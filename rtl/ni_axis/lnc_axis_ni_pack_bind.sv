// Stream packet builder checker bind

bind lnc_axis_ni_pack lnc_axis_ni_pack_chk #(
    .SOURCES(SOURCES)
) u_pack_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .src_valid(src_valid),
    .src_kind (src_kind),
    .src_take (src_take)
);
