// Reach set of one router

module lnc_reach #(
    parameter int unsigned MESH_X = lnc_pkg::MESH_DIM_MAX,
    parameter int unsigned MESH_Y = lnc_pkg::MESH_DIM_MAX
) (
    input logic clk,
    input logic rst_n,
    input lnc_pkg::coord_t tile,
    input lnc_pkg::fstate_t [MESH_Y-1:0][MESH_X-1:0] records,
    input logic restart,
    output lnc_pkg::tile_set_t reach,
    output logic busy
);
  import lnc_pkg::*;

  localparam int unsigned NORTH = 0;
  localparam int unsigned EAST = 1;
  localparam int unsigned SOUTH = 2;
  localparam int unsigned WEST = 3;

  typedef logic [MESH_Y-1:0][MESH_X-1:0] grid_t;

  grid_t live_east;
  grid_t live_south;
  grid_t start;
  grid_t work_q;
  grid_t work_next;
  grid_t done_q;
  logic running_q;
  logic settled;

  // Mark the live links of the mesh
  // A link is live while neither end router is dead and neither end reports it dead.
  always_comb begin
    live_east  = '0;
    live_south = '0;
    for (int y = 0; y < int'(MESH_Y); y++) begin
      for (int x = 0; x < int'(MESH_X); x++) begin
        if (x + 1 < int'(MESH_X)) begin
          live_east[y][x] = !records[y][x].router_dead && !records[y][x].link_dead[EAST]
              && !records[y][x+1].router_dead && !records[y][x+1].link_dead[WEST];
        end
        if (y + 1 < int'(MESH_Y)) begin
          live_south[y][x] = !records[y][x].router_dead && !records[y][x].link_dead[SOUTH]
              && !records[y+1][x].router_dead && !records[y+1][x].link_dead[NORTH];
        end
      end
    end
  end

  // Start from the own tile
  always_comb begin
    start = '0;
    for (int y = 0; y < int'(MESH_Y); y++) begin
      for (int x = 0; x < int'(MESH_X); x++) begin
        start[y][x] = tile == coord_t'{y: COORD_W'(y), x: COORD_W'(x)};
      end
    end
  end

  // Grow the set by one hop over every live link
  always_comb begin
    work_next = work_q;
    for (int y = 0; y < int'(MESH_Y); y++) begin
      for (int x = 0; x < int'(MESH_X); x++) begin
        if (x > 0) work_next[y][x] |= work_q[y][x-1] && live_east[y][x-1];
        if (x + 1 < int'(MESH_X)) work_next[y][x] |= work_q[y][x+1] && live_east[y][x];
        if (y > 0) work_next[y][x] |= work_q[y-1][x] && live_south[y-1][x];
        if (y + 1 < int'(MESH_Y)) work_next[y][x] |= work_q[y+1][x] && live_south[y][x];
      end
    end
  end

  assign settled = work_next == work_q;

  // Iterate until the set stops growing, then publish it
  // A change of the records restarts the pass, and the published set stays the
  // last completed one, which can only claim more tiles than are reachable.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      work_q <= start;
      running_q <= 1'b1;
      done_q <= '1;
    end else if (restart) begin
      work_q <= start;
      running_q <= 1'b1;
    end else if (running_q) begin
      work_q <= work_next;
      if (settled) begin
        running_q <= 1'b0;
        done_q <= work_q;
      end
    end
  end

  // Map the grid onto the tile set, tiles outside the mesh unreachable
  always_comb begin
    reach = '0;
    for (int y = 0; y < int'(MESH_Y); y++) begin
      for (int x = 0; x < int'(MESH_X); x++) begin
        reach[{COORD_W'(y), COORD_W'(x)}] = done_q[y][x];
      end
    end
  end

  assign busy = running_q;

endmodule
