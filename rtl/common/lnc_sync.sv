// Flop synchronizer

module lnc_sync #(
    parameter int WIDTH = 1,
    parameter int STAGES = 2,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] d,
    output logic [WIDTH-1:0] q
);

  logic [WIDTH-1:0] stage  [STAGES];
  logic [WIDTH-1:0] sample;

`ifdef LNC_SYNC_JITTER
  // Model a first stage that resolves one cycle late
  // Testbenches define this to add the capture uncertainty of a real
  // synchronizer. The whole word is held, so a Gray pointer stays a value it
  // once had.
  logic late = 1'b0;

  always_ff @(posedge clk) begin
    late <= !late && ($urandom_range(1) == 0);
  end

  assign sample = late ? stage[0] : d;
`else
  assign sample = d;
`endif

  // Shift through stages
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < STAGES; i++) begin
        stage[i] <= RESET_VALUE;
      end
    end else begin
      stage[0] <= sample;
      for (int i = 1; i < STAGES; i++) begin
        stage[i] <= stage[i-1];
      end
    end
  end

  assign q = stage[STAGES-1];

endmodule
