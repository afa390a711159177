// Round-robin arbiter with priority classes

module lnc_prio_rr_arb #(
    parameter int N = 4,
    parameter int CLASS_W = 2
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic [      N-1:0]              req,
    input  logic [      N-1:0][CLASS_W-1:0] req_class,
    input  logic                            advance,
    output logic [      N-1:0]              grant,
    output logic [CLASS_W-1:0]              grant_class
);

  localparam int CLASSES = 1 << CLASS_W;

  logic [CLASSES-1:0] class_present;
  logic [CLASS_W-1:0] top;
  logic [N-1:0] above_last[CLASSES];
  logic [N-1:0][CLASSES-1:0] class_hot;
  logic [N-1:0][N-1:0] overtaken;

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

  // Find highest class present
  // The winner always has this class, so its class is known without a
  // multiplexer behind the grant.
  always_comb begin
    class_present = '0;
    for (int i = 0; i < N; i++) begin
      class_present[req_class[i]] |= req[i];
    end
    top = '0;
    for (int c = 0; c < CLASSES; c++) begin
      if (class_present[c]) top = CLASS_W'(c);
    end
  end

  assign grant_class = top;

  for (genvar i = 0; i < N; i++) begin : g_eligible
    assign eligible[i] = req[i] && (req_class[i] == top);
  end

  // Order every pair of inputs
  // Input j goes before input i when its class is higher, or when both have
  // the same class and j comes first after that class's last winner. The
  // order depends on the classes and pointers alone, so it forms in parallel
  // with the requests, and the grant is one AND across them. Each class's
  // pointer gives its own order, which the one-hot classes pick, because a
  // pointer selected by class would load every class bit with a multiplexer.
  for (genvar i = 0; i < N; i++) begin : g_class
    for (genvar c = 0; c < CLASSES; c++) begin : g_hot
      assign class_hot[i][c] = req_class[i] == CLASS_W'(c);
    end
  end

  for (genvar i = 0; i < N; i++) begin : g_order
    for (genvar j = 0; j < N; j++) begin : g_other
      if (j == i) begin : g_self
        assign overtaken[i][j] = 1'b0;
      end else begin : g_pair
        logic [CLASSES-1:0] first;

        for (genvar c = 0; c < CLASSES; c++) begin : g_pointer_order
          if (j < i) begin : g_below
            assign first[c] = above_last[c][j] || !above_last[c][i];
          end else begin : g_above
            assign first[c] = above_last[c][j] && !above_last[c][i];
          end
        end

        assign overtaken[i][j] = (req_class[j] > req_class[i])
            || ((class_hot[i] & class_hot[j] & first) != '0);
      end
    end

    // Grant a request that no other request goes before
    assign grant[i] = req[i] && ((req & overtaken[i]) == '0);
  end

  // Move pointer of the winning class
  // Each class keeps its own pointer, because wins of a higher class would
  // otherwise move it and could starve a member of a lower one.
  for (genvar c = 0; c < CLASSES; c++) begin : g_pointer
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        above_last[c] <= '1;
      end else if (advance && (top == CLASS_W'(c)) && (grant != '0)) begin
        above_last[c] <= ones_above_lowest(grant);
      end
    end
  end

endmodule
