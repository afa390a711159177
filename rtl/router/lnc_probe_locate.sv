// Locate stage of the probe pipeline

module lnc_probe_locate #(
    parameter int unsigned NUM_VC = lnc_pkg::NUM_VC_DEFAULT,
    parameter int unsigned NUM_RVC = lnc_pkg::NUM_RVC_DEFAULT,
    parameter int unsigned NSW = lnc_pkg::NUM_PORTS * lnc_pkg::NUM_CLASSES * NUM_VC,
    localparam int unsigned NRV = lnc_pkg::NUM_CLASSES * NUM_RVC,
    localparam int unsigned NREC_IN = lnc_pkg::NUM_MESH_PORTS * NRV * lnc_probe_pkg::CIRCUIT_TAGS,
    localparam int unsigned NREC = NREC_IN + NSW,
    localparam int unsigned NOVC = lnc_pkg::NUM_PORTS * NRV * lnc_probe_pkg::CIRCUIT_TAGS,
    localparam int unsigned REQ_W = $clog2(NREC + NOVC)
) (
    input logic clk,
    input logic rst_n,
    input logic stall,
    input logic flush,

    // Step of stage 1
    input logic s1_valid,
    input logic [REQ_W-1:0] s1_id,
    input lnc_probe_pkg::event_e s1_kind,

    // Heads and output VC entries that name a destination
    input lnc_pkg::head_t [NREC_IN-1:0] arrival_head,
    input lnc_pkg::head_t [NSW-1:0] switch_head,
    input lnc_probe_pkg::ovc_t [NOVC-1:0] out,

    // Reroute cache fill of stage 4, a cycle late
    input logic fill_valid,
    input lnc_pkg::coord_t fill_dst,
    input logic [1:0] fill_index,
    input logic fill_cut,

    // Tiles this router reaches over live links
    input lnc_pkg::tile_set_t reach,

    // Step of stage 3
    output logic s2_valid,
    output logic [REQ_W-1:0] s2_id,
    output lnc_probe_pkg::event_e s2_kind,
    output logic [lnc_probe_pkg::REC_W-1:0] s2_rec,
    output logic [lnc_probe_pkg::OVC_W-1:0] s2_out,
    output logic s2_cached,
    output logic [1:0] s2_cached_index,
    output logic s2_cached_cut
);
  import lnc_pkg::*;
  import lnc_probe_pkg::*;

  logic [REC_W-1:0] s1_rec;
  logic [OVC_W-1:0] s1_out;
  coord_t s1_dst;
  logic cache_hit;
  logic [1:0] cache_index;
  logic cache_cut;

  // Find the record of the event and its destination
  always_comb begin
    s1_rec = '0;
    s1_out = '0;
    s1_dst = '0;
    if (s1_id < REQ_W'(NREC_IN)) begin
      s1_rec = REC_W'(s1_id);
      for (int r = 0; r < NREC_IN; r++) begin
        if (s1_id == REQ_W'(r)) s1_dst = arrival_head[r].dst;
      end
    end else if (s1_id < REQ_W'(NREC)) begin
      s1_rec = REC_W'(s1_id);
      for (int s = 0; s < NSW; s++) begin
        if (s1_id == REQ_W'(NREC_IN + s)) s1_dst = switch_head[s].dst;
      end
    end else begin
      s1_out = OVC_W'(s1_id - REQ_W'(NREC));
      for (int e = 0; e < NOVC; e++) begin
        if (s1_id == REQ_W'(NREC + e)) begin
          s1_rec = out[e].src;
          s1_dst = out[e].owner.dst;
        end
      end
    end
  end

  lnc_route_cache u_cache (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .lookup_dst  (s1_dst),
      .lookup_hit  (cache_hit),
      .lookup_index(cache_index),
      .lookup_cut  (cache_cut),
      .fill_valid  (fill_valid),
      .fill_dst    (fill_dst),
      .fill_index  (fill_index),
      .fill_cut    (fill_cut)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
      s2_id <= '0;
      s2_kind <= EV_NONE;
      s2_rec <= '0;
      s2_out <= '0;
      s2_cached <= 1'b0;
      s2_cached_index <= '0;
      s2_cached_cut <= 1'b0;
    end else if (!stall) begin
      s2_valid <= s1_valid;
      s2_id <= s1_id;
      s2_kind <= s1_kind;
      s2_rec <= s1_rec;
      s2_out <= s1_out;
      s2_cached <= cache_hit;
      s2_cached_index <= cache_index;
      s2_cached_cut <= cache_cut || !reach[{s1_dst.y, s1_dst.x}];
    end
  end

endmodule
