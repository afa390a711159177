// Round-robin arbiter with priority classes

module lnc_prio_rr_arb #(
    parameter int N = 4,
    parameter int CLASS_W = 2
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic [N-1:0]              req,
    input  logic [N-1:0][CLASS_W-1:0] req_class,
    input  logic                      advance,
    output logic [N-1:0]              grant
);

  localparam int CLASSES = 1 << CLASS_W;
  localparam int SEGMENTS = 2 * CLASSES;

  logic [CLASSES-1:0] class_present;
  logic [CLASSES-1:0] top_class;
  logic [N-1:0] above_last[CLASSES];
  logic [CLASSES-1:0][N-1:0] class_member;
  logic [SEGMENTS-1:0][N-1:0] ordered;
  logic [SEGMENTS-1:0][N-1:0] first;

  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [N-1:0] eligible;
  /* verilator lint_on UNUSEDSIGNAL */

  // Mark bits above the lowest set bit
  // The prefix OR doubles its span each step, so the depth grows with log N
  // instead of the ripple of an adder.
  function automatic logic [N-1:0] ones_above_lowest(logic [N-1:0] vector);
    logic [N-1:0] result;
    result = vector << 1;
    for (int span = 1; span < N; span *= 2) begin
      result |= result << span;
    end
    return result;
  endfunction

  // Pick lowest set bit of all segments
  function automatic logic [SEGMENTS*N-1:0] lowest_one(logic [SEGMENTS*N-1:0] vector);
    logic [SEGMENTS*N-1:0] above;
    above = vector << 1;
    for (int span = 1; span < SEGMENTS * N; span *= 2) begin
      above |= above << span;
    end
    return vector & ~above;
  endfunction

  // Pick highest set bit
  function automatic logic [CLASSES-1:0] highest_one(logic [CLASSES-1:0] vector);
    logic [CLASSES-1:0] result;
    logic found;
    result = '0;
    found  = 1'b0;
    for (int c = CLASSES - 1; c >= 0; c--) begin
      if (vector[c] && !found) begin
        result[c] = 1'b1;
        found = 1'b1;
      end
    end
    return result;
  endfunction

  // Find highest class present
  always_comb begin
    class_present = '0;
    for (int i = 0; i < N; i++) begin
      class_present[req_class[i]] |= req[i];
    end
  end

  assign top_class = highest_one(class_present);

  // Mark the requests of the top class
  for (genvar i = 0; i < N; i++) begin : g_eligible
    assign eligible[i] = req[i] && top_class[req_class[i]];
  end

  // Order requests by class, then by pointer
  // Each class has a segment above its last winner and a segment of all its
  // requests, highest class first. One search over the segments finds the
  // grant, so the top class need not be known before the pointer is applied.
  always_comb begin
    for (int c = 0; c < CLASSES; c++) begin
      for (int i = 0; i < N; i++) begin
        class_member[c][i] = req_class[i] == CLASS_W'(c);
      end
    end
  end

  for (genvar c = 0; c < CLASSES; c++) begin : g_segment
    localparam int MASKED = 2 * (CLASSES - 1 - c);
    assign ordered[MASKED]   = req & class_member[c] & above_last[c];
    assign ordered[MASKED+1] = req & class_member[c];
  end

  // Grant first request in order
  assign first = lowest_one(ordered);

  always_comb begin
    grant = '0;
    for (int s = 0; s < SEGMENTS; s++) begin
      grant |= first[s];
    end
  end

  // Move pointer of the winning class
  // Each class keeps its own pointer, because wins of a higher class would
  // otherwise move it and could starve a member of a lower one.
  for (genvar c = 0; c < CLASSES; c++) begin : g_pointer
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        above_last[c] <= '1;
      end else if (advance && top_class[c] && (grant != '0)) begin
        above_last[c] <= ones_above_lowest(grant);
      end
    end
  end

endmodule
