// Stream NI mesh side checker bind

bind lnc_axis_ni_mesh lnc_axis_ni_mesh_chk u_mesh_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .credit_in_valid(credit_in_valid),
    .notice_in_valid(notice_in_valid),
    .class1_valid   (class_valid[1]),
    .class1_ready   (class_ready[1])
);
