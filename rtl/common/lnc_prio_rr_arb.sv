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

  logic [CLASSES-1:0] class_present;
  logic [CLASSES-1:0] top_class;
  logic [N-1:0] eligible;
  logic [N-1:0] above_last[CLASSES];
  logic [N-1:0] pointer_mask;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_grant;
  logic [N-1:0] plain_grant;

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

  // Pick lowest set bit
  function automatic logic [N-1:0] lowest_one(logic [N-1:0] vector);
    return vector & ~ones_above_lowest(vector);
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

  // Mask lower classes
  for (genvar i = 0; i < N; i++) begin : g_eligible
    assign eligible[i] = req[i] && top_class[req_class[i]];
  end

  // Select pointer of the top class
  always_comb begin
    pointer_mask = '0;
    for (int c = 0; c < CLASSES; c++) begin
      pointer_mask |= top_class[c] ? above_last[c] : '0;
    end
  end

  // Prefer requests above the last winner
  assign masked_req = eligible & pointer_mask;
  assign masked_grant = lowest_one(masked_req);
  assign plain_grant = lowest_one(eligible);
  assign grant = (masked_req != '0) ? masked_grant : plain_grant;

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
