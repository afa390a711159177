// Reset synchronizer

module lnc_reset_sync #(
    parameter int STAGES = 2
) (
    input  logic clk,
    input  logic rst_in_n,
    output logic rst_n
);

  logic [STAGES-1:0] stage;

  // Assert at once, release on the clock
  // These are the only flops of the design with an asynchronous reset, because
  // the request can arrive while the clock is stopped or unrelated.
  always_ff @(posedge clk or negedge rst_in_n) begin
    if (!rst_in_n) begin
      stage <= '0;
    end else begin
      stage <= {stage[STAGES-2:0], 1'b1};
    end
  end

  assign rst_n = stage[STAGES-1];

endmodule
