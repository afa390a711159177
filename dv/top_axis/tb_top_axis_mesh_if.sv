// Stream top testbench mesh clock, reset and fuses

interface tb_top_axis_mesh_if #(
    parameter int unsigned MESH_X = 4,
    parameter int unsigned MESH_Y = 4
) (
    input logic clk
);
  logic                         rst_n;
  logic [    MESH_X*MESH_Y-1:0] fuse_tile_dead;
  logic [(MESH_X-1)*MESH_Y-1:0] fuse_link_dead_h;
  logic [MESH_X*(MESH_Y-1)-1:0] fuse_link_dead_v;

  // Check that the fuses hold still while the mesh reset is asserted
  a_fuses_stable :
  assert property (@(posedge clk) !rst_n && $past(
      !rst_n
  ) |-> $stable(
      {fuse_tile_dead, fuse_link_dead_h, fuse_link_dead_v}
  ))
  else tb_top_axis_pkg::tb_clock::assertion_failed("fuses changed during the mesh reset");
endinterface
