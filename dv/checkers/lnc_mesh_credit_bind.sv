// Credit invariant checker attachment to the mesh testbench

bind tb_mesh lnc_mesh_credit_chk #(
    .MESH_X (MESH_X),
    .MESH_Y (MESH_Y),
    .NUM_VC (NUM_VC),
    .NUM_RVC(NUM_RVC)
) u_credit_chk (
    .clk  (clk),
    .rst_n(rst_n)
);
