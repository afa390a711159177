// Target-side timeout count check

module lnc_axi_ni_fence #(
    parameter int FLIT_W = 256,
    parameter int MESH_X = 4,
    parameter int MESH_Y = 4
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         first,
    input  lnc_pkg::coord_t              first_src,
    input  logic                         deliver,
    input  logic            [FLIT_W-1:0] flit_in,
    output logic            [FLIT_W-1:0] flit_out
);

  import lnc_pkg::*;
  import lnc_ni_pkg::*;

  localparam int NT = MESH_X * MESH_Y;
  localparam int CHUNKS = chunks_per_flit(FLIT_W);
  localparam int ATTR_FLIT = 2 / CHUNKS;
  localparam int ATTR_CHUNK = 2 % CHUNKS;
  localparam int INDEX_W = 2;

  logic [INDEX_W-1:0] count;
  logic [INDEX_W-1:0] index;
  coord_t src_q;
  coord_t src;
  attr_t attr;
  attr_t verdict;
  logic attr_now;
  logic [FENCE_W-1:0] seen_fence[NT];
  logic [NT-1:0] seen_valid;
  logic [FENCE_W-1:0] entry;
  logic entry_valid;
  logic update;
  logic [FENCE_W-1:0] gap;

  // Tile number of a coordinate
  function automatic int unsigned tile_number(coord_t where);
    return int'(where.y) * MESH_X + int'(where.x);
  endfunction

  // Find the attribute chunk of the packet
  assign index = first ? '0 : count;
  assign src = first ? first_src : src_q;
  assign attr = attr_t'(flit_in[ATTR_CHUNK*CHUNK_W+:CHUNK_W]);
  assign attr_now = (index == INDEX_W'(ATTR_FLIT));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
    end else if (deliver && (index != '1)) begin
      count <= index + INDEX_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (deliver && first) begin
      src_q <= first_src;
    end
  end

  // Compare the count with the source's last
  // A count below one already taken marks the request stale, and the target
  // refuses it. A higher count marks it to wait until m_axi is idle.
  always_comb begin
    entry = '0;
    entry_valid = 1'b0;
    for (int t = 0; t < NT; t++) begin
      if (tile_number(src) == t) begin
        entry = seen_fence[t];
        entry_valid = seen_valid[t];
      end
    end
  end

  assign gap = entry - attr.fence;

  always_comb begin
    verdict = attr;
    verdict.stale = entry_valid && (gap != '0) && !gap[FENCE_W-1];
    verdict.advance = entry_valid && gap[FENCE_W-1];
  end

  always_comb begin
    flit_out = flit_in;
    if (attr_now) begin
      flit_out[ATTR_CHUNK*CHUNK_W+:CHUNK_W] = verdict;
    end
  end

  // Keep the last count taken from every source
  assign update = deliver && attr_now && !verdict.stale;

  for (genvar t = 0; t < NT; t++) begin : g_seen
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        seen_valid[t] <= 1'b0;
      end else if (update && (tile_number(src) == t)) begin
        seen_valid[t] <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (update && (tile_number(src) == t)) begin
        seen_fence[t] <= attr.fence;
      end
    end
  end

endmodule
