// Registered two-entry buffer

module lnc_axi_ni_skid #(
    parameter int WIDTH = 8
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             flush,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  logic spare_valid;
  logic [WIDTH-1:0] spare;
  logic out_free;

  // Take input while the spare entry is empty
  assign in_ready = !spare_valid;
  assign out_free = !out_valid || out_ready;

  // Keep the oldest entry in the output register
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      out_valid   <= 1'b0;
      spare_valid <= 1'b0;
    end else if (out_free) begin
      out_valid   <= spare_valid || in_valid;
      spare_valid <= 1'b0;
    end else if (in_valid && in_ready) begin
      spare_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (out_free) begin
      out_data <= spare_valid ? spare : in_data;
    end
    if (!out_free && in_valid && in_ready) begin
      spare <= in_data;
    end
  end

endmodule
