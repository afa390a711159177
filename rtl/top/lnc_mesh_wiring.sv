// Mesh links and fuses

module lnc_mesh_wiring #(
    parameter int MESH_X = lnc_pkg::MESH_X_DEFAULT,
    parameter int MESH_Y = lnc_pkg::MESH_Y_DEFAULT,
    parameter int FLIT_W = lnc_pkg::FLIT_W_DEFAULT,
    localparam int NT = MESH_X * MESH_Y,
    localparam int H_LINKS = (MESH_X - 1) * MESH_Y,
    localparam int V_LINKS = MESH_X * (MESH_Y - 1),
    localparam int LINK_W = lnc_pkg::link_word_w(FLIT_W)
) (
    // Links, by tile and mesh port
    input  logic [NT-1:0][3:0]             link_tx_valid,
    input  logic [NT-1:0][3:0][LINK_W-1:0] link_tx_word,
    output logic [NT-1:0][3:0]             link_rx_valid,
    output logic [NT-1:0][3:0][LINK_W-1:0] link_rx_word,

    // Mesh fuses
    input logic [     NT-1:0] fuse_tile_dead,
    input logic [H_LINKS-1:0] fuse_link_dead_h,
    input logic [V_LINKS-1:0] fuse_link_dead_v,

    // Fuses, by tile and mesh port
    output logic [NT-1:0][3:0]      fuse_link_dead,
    output logic [NT-1:0][3:0]      fuse_neighbor_dead,
    output logic [NT-1:0][3:0][3:0] fuse_neighbor_link_dead
);

  for (genvar y = 0; y < MESH_Y; y++) begin : g_row
    for (genvar x = 0; x < MESH_X; x++) begin : g_column
      localparam int T = y * MESH_X + x;

      // Join links to the neighbors, north 0, east 1, south 2, west 3
      // An edge port sees no neighbor, so its receiver stays idle.
      if (y > 0) begin : g_north
        assign link_rx_valid[T][0] = link_tx_valid[T-MESH_X][2];
        assign link_rx_word[T][0] = link_tx_word[T-MESH_X][2];
        assign fuse_link_dead[T][0] = fuse_link_dead_v[(y-1)*MESH_X+x] || fuse_tile_dead[T-MESH_X];
        assign fuse_neighbor_dead[T][0] = fuse_tile_dead[T-MESH_X];
        assign fuse_neighbor_link_dead[T][0] = fuse_link_dead[T-MESH_X] | {4{fuse_tile_dead[T-MESH_X]}};
      end else begin : g_north_edge
        assign link_rx_valid[T][0] = 1'b0;
        assign link_rx_word[T][0] = '0;
        assign fuse_link_dead[T][0] = 1'b1;
        assign fuse_neighbor_dead[T][0] = 1'b1;
        assign fuse_neighbor_link_dead[T][0] = '1;
      end

      if (x < MESH_X - 1) begin : g_east
        assign link_rx_valid[T][1] = link_tx_valid[T+1][3];
        assign link_rx_word[T][1] = link_tx_word[T+1][3];
        assign fuse_link_dead[T][1] = fuse_link_dead_h[y*(MESH_X-1)+x] || fuse_tile_dead[T+1];
        assign fuse_neighbor_dead[T][1] = fuse_tile_dead[T+1];
        assign fuse_neighbor_link_dead[T][1] = fuse_link_dead[T+1] | {4{fuse_tile_dead[T+1]}};
      end else begin : g_east_edge
        assign link_rx_valid[T][1] = 1'b0;
        assign link_rx_word[T][1] = '0;
        assign fuse_link_dead[T][1] = 1'b1;
        assign fuse_neighbor_dead[T][1] = 1'b1;
        assign fuse_neighbor_link_dead[T][1] = '1;
      end

      if (y < MESH_Y - 1) begin : g_south
        assign link_rx_valid[T][2] = link_tx_valid[T+MESH_X][0];
        assign link_rx_word[T][2] = link_tx_word[T+MESH_X][0];
        assign fuse_link_dead[T][2] = fuse_link_dead_v[y*MESH_X+x] || fuse_tile_dead[T+MESH_X];
        assign fuse_neighbor_dead[T][2] = fuse_tile_dead[T+MESH_X];
        assign fuse_neighbor_link_dead[T][2] = fuse_link_dead[T+MESH_X] | {4{fuse_tile_dead[T+MESH_X]}};
      end else begin : g_south_edge
        assign link_rx_valid[T][2] = 1'b0;
        assign link_rx_word[T][2] = '0;
        assign fuse_link_dead[T][2] = 1'b1;
        assign fuse_neighbor_dead[T][2] = 1'b1;
        assign fuse_neighbor_link_dead[T][2] = '1;
      end

      if (x > 0) begin : g_west
        assign link_rx_valid[T][3] = link_tx_valid[T-1][1];
        assign link_rx_word[T][3] = link_tx_word[T-1][1];
        assign fuse_link_dead[T][3] = fuse_link_dead_h[y*(MESH_X-1)+x-1] || fuse_tile_dead[T-1];
        assign fuse_neighbor_dead[T][3] = fuse_tile_dead[T-1];
        assign fuse_neighbor_link_dead[T][3] = fuse_link_dead[T-1] | {4{fuse_tile_dead[T-1]}};
      end else begin : g_west_edge
        assign link_rx_valid[T][3] = 1'b0;
        assign link_rx_word[T][3] = '0;
        assign fuse_link_dead[T][3] = 1'b1;
        assign fuse_neighbor_dead[T][3] = 1'b1;
        assign fuse_neighbor_link_dead[T][3] = '1;
      end
    end
  end

endmodule
