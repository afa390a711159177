// Fault manager checker bind

bind lnc_fmgr lnc_fmgr_chk #(
    .NOTICE_CYCLES(NOTICE_CYCLES),
    .MESH_X       (MESH_X),
    .MESH_Y       (MESH_Y)
) u_fmgr_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .tile            (tile),
    .fuse_tile_dead  (fuse_tile_dead),
    .fuse_link_dead  (fuse_link_dead),
    .soft_link_dead  (soft_link_dead),
    .link_dead       (link_dead),
    .port_failed     (port_failed),
    .force_dead      (force_dead),
    .rx_msg          (rx_msg),
    .tx_msg          (tx_msg),
    .tx_ready        (tx_ready),
    .map             (map_q),
    .changed         (faults.changed),
    .router_dead     (router_dead),
    .link_died       (link_died),
    .records         (records),
    .neighbor_records(neighbor_record_q),
    .reach           (faults.reach),
    .reach_busy      (reach_busy)
);
