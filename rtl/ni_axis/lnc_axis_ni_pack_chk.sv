// Stream packet builder checker

module lnc_axis_ni_pack_chk #(
    parameter int SOURCES = 3
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                [SOURCES-1:0] src_valid,
    input lnc_pkg::flit_kind_e [SOURCES-1:0] src_kind,
    input logic                [SOURCES-1:0] src_take
);

  import lnc_ni_pkg::is_head;
  import lnc_ni_pkg::is_tail;

  logic [SOURCES-1:0] in_packet;

  // Track packets in progress per source
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_packet <= '0;
    end else begin
      for (int s = 0; s < SOURCES; s++) begin
        if (src_take[s]) begin
          in_packet[s] <= !is_tail(src_kind[s]);
        end
      end
    end
  end

  for (genvar s = 0; s < SOURCES; s++) begin : g_source
    // Take only offered flits
    a_take_valid :
    assert property (@(posedge clk) disable iff (!rst_n) src_take[s] |-> src_valid[s])
    else $error("source %0d flit taken without a valid", s);

    // Start every packet with a head and nest none
    a_head_first :
    assert property (@(posedge clk) disable iff (!rst_n) src_valid[s] && !in_packet[s] |-> is_head(
        src_kind[s]
    ))
    else $error("source %0d offers a packet without a head", s);

    a_no_nested_head :
    assert property (@(posedge clk) disable iff (!rst_n) src_valid[s] && in_packet[s] |-> !is_head(
        src_kind[s]
    ))
    else $error("source %0d offers a head in_packet a packet", s);
  end

endmodule
