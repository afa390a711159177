// Arbiter checker

module lnc_arb_chk #(
    parameter int N = 4
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] req,
    input logic         advance,
    input logic [N-1:0] grant
);

  localparam int COUNT_W = $clog2(N + 1) + 1;

  logic [COUNT_W-1:0] wait_count[N];

  // Count grants to others while each input waits
  for (genvar i = 0; i < N; i++) begin : g_wait
    always_ff @(posedge clk) begin
      if (!rst_n || !req[i]) begin
        wait_count[i] <= '0;
      end else if (advance && (grant != '0)) begin
        if (grant[i]) begin
          wait_count[i] <= '0;
        end else if (wait_count[i] != '1) begin
          wait_count[i] <= wait_count[i] + COUNT_W'(1);
        end
      end
    end

    a_fair :
    assert property (@(posedge clk) disable iff (!rst_n) wait_count[i] < COUNT_W'(N))
    else $error("input %0d waited through %0d grants", i, wait_count[i]);
  end

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({req, advance, grant}))
  else $error("unknown request, advance or grant");

  a_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("grant %b is not one-hot", grant);

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0)
  else $error("grant %b without request %b", grant, req);

  a_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n) (req != '0) |-> (grant != '0))
  else $error("request %b left without grant", req);

endmodule
