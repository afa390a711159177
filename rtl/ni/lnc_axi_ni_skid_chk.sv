// Registered two-entry buffer checker

module lnc_axi_ni_skid_chk #(
    parameter int WIDTH = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             flush,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data
);

  // Hold the output until it is taken
  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_valid && !out_ready && !flush |=> out_valid && $stable(
      out_data
  ))
  else $error("buffer output changed before it was taken");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {in_valid, in_ready, out_valid}
  ) && (!out_valid || !$isunknown(
      {out_ready, out_data}
  )))
  else $error("unknown buffer control or data");

  // Keep words in order through the spare entry
  logic [WIDTH-1:0] expected[$];

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      expected.delete();
    end else begin
      if (out_valid && out_ready) begin
        if (expected.size() == 0) begin
          $error("buffer delivered a word it was never given");
        end else begin
          if (expected[0] != out_data) begin
            $error("buffer delivered %h, expected %h", out_data, expected[0]);
          end
          void'(expected.pop_front());
        end
      end
      if (in_valid && in_ready) begin
        expected.push_back(in_data);
      end
    end
  end

endmodule
