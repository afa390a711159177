// Allocator checker

module lnc_alloc_chk #(
    parameter int unsigned NUM_PORTS = lnc_pkg::NUM_PORTS,
    parameter int unsigned GROUPS = 4
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic [NUM_PORTS-1:0][NUM_PORTS-1:0][GROUPS-1:0] va_grant_at,
    input logic [NUM_PORTS-1:0][NUM_PORTS-1:0]             st_grant_at,
    input logic [NUM_PORTS-1:0]                            sa_granted
);

  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] st_grant_by_input;

  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_output
    for (genvar i = 0; i < NUM_PORTS; i++) begin : g_input
      assign st_grant_by_input[i][o] = st_grant_at[o][i];
    end

    a_va_one_hot :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(va_grant_at[o]))
    else $error("output %0d VC grant %b is not one-hot", o, va_grant_at[o]);

    a_st_one_hot :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(st_grant_at[o]))
    else $error("output %0d switch grant %b is not one-hot", o, st_grant_at[o]);
  end

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_input
    a_input_once :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(st_grant_by_input[i]))
    else $error("input %0d granted by outputs %b", i, st_grant_by_input[i]);

    a_read_matches :
    assert property (@(posedge clk) disable iff (!rst_n)
        sa_granted[i] == (st_grant_by_input[i] != '0))
    else $error("input %0d read does not match its switch grant", i);
  end

endmodule
