// Flop FIFO

module lnc_axi_ni_fifo #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 2,
    parameter bit RESERVED = 1'b0,
    localparam int COUNT_W = $clog2(DEPTH + 1),
    localparam int INDEX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               flush,
    input  logic               in_valid,
    output logic               in_ready,
    input  logic [  WIDTH-1:0] in_data,
    output logic               out_valid,
    input  logic               out_ready,
    output logic [  WIDTH-1:0] out_data,
    output logic [COUNT_W-1:0] count
);

  logic [WIDTH-1:0] entry[DEPTH];
  logic [INDEX_W-1:0] write_index;
  logic [INDEX_W-1:0] read_index;
  logic push;
  logic pop;

  assign in_ready  = (count != COUNT_W'(DEPTH));
  assign out_valid = (count != '0);
  // Select the oldest entry
  // Only indices below DEPTH are compared, so no read passes the last entry.
  always_comb begin
    out_data = entry[0];
    for (int i = 1; i < DEPTH; i++) begin
      if (read_index == INDEX_W'(i)) begin
        out_data = entry[i];
      end
    end
  end
  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // Step an index around the ring
  function automatic logic [INDEX_W-1:0] step(logic [INDEX_W-1:0] index);
    return (index == INDEX_W'(DEPTH - 1)) ? '0 : index + INDEX_W'(1);
  endfunction

  // Store entry
  always_ff @(posedge clk) begin
    if (push) begin
      entry[write_index] <= in_data;
    end
  end

  // Move pointers
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      write_index <= '0;
      read_index <= '0;
      count <= '0;
    end else begin
      if (push) begin
        write_index <= step(write_index);
      end
      if (pop) begin
        read_index <= step(read_index);
      end
      count <= count + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

endmodule
