// Reroute cache

module lnc_route_cache #(
    parameter int unsigned ENTRIES = 16
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  flush,
    input  lnc_pkg::coord_t       lookup_dst,
    output logic                  lookup_hit,
    output logic            [1:0] lookup_index,
    output logic                  lookup_cut,
    input  logic                  fill_valid,
    input  lnc_pkg::coord_t       fill_dst,
    input  logic            [1:0] fill_index,
    input  logic                  fill_cut
);
  import lnc_pkg::*;

  localparam int unsigned INDEX_W = $clog2(ENTRIES);

  logic [ENTRIES-1:0] valid;
  logic [ENTRIES-1:0] cut;
  coord_t [ENTRIES-1:0] dst;
  logic [ENTRIES-1:0][1:0] port_index;
  logic [INDEX_W-1:0] victim;
  logic [ENTRIES-1:0] lookup_match;
  logic [ENTRIES-1:0] fill_match;
  logic fill_hit;
  logic [INDEX_W-1:0] fill_slot;
  logic [INDEX_W-1:0] free_slot;
  logic free_any;

  // Look up one destination
  for (genvar e = 0; e < ENTRIES; e++) begin : g_match
    assign lookup_match[e] = valid[e] && dst[e] == lookup_dst;
    assign fill_match[e]   = valid[e] && dst[e] == fill_dst;
  end

  always_comb begin
    lookup_index = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      lookup_index |= lookup_match[e] ? port_index[e] : 2'b00;
    end
  end

  // Tell route entries from cut-off entries
  assign lookup_hit = (lookup_match & ~cut) != '0;
  assign lookup_cut = (lookup_match & cut) != '0;

  // Choose the slot of a fill: the same destination, a free slot, or the oldest fill
  always_comb begin
    fill_slot = '0;
    free_slot = '0;
    free_any  = 1'b0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (fill_match[e]) fill_slot = INDEX_W'(e);
      if (!valid[e]) begin
        free_slot = INDEX_W'(e);
        free_any  = 1'b1;
      end
    end
  end

  assign fill_hit = fill_match != '0;

  // Flush route entries only
  // A destination cut off stays so until the next mesh reset, so its entry
  // outlives every change of the fault map.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid  <= '0;
      cut    <= '0;
      victim <= '0;
    end else if (flush) begin
      valid  <= valid & cut;
      victim <= '0;
    end else if (fill_valid) begin
      if (fill_hit) begin
        port_index[fill_slot] <= fill_index;
        cut[fill_slot] <= fill_cut;
      end else if (free_any) begin
        valid[free_slot] <= 1'b1;
        cut[free_slot] <= fill_cut;
        dst[free_slot] <= fill_dst;
        port_index[free_slot] <= fill_index;
      end else begin
        cut[victim] <= fill_cut;
        dst[victim] <= fill_dst;
        port_index[victim] <= fill_index;
        victim <= victim + 1'b1;
      end
    end
  end

endmodule
