// Small queue with two ordered writes per cycle

module lnc_probe_fifo #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               flush,
    input  logic               push_first,
    input  logic [  WIDTH-1:0] data_first,
    input  logic               push_second,
    input  logic [  WIDTH-1:0] data_second,
    input  logic               pop,
    output logic               valid,
    output logic [  WIDTH-1:0] data,
    output logic [COUNT_W-1:0] count
);

  localparam int unsigned INDEX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic [DEPTH-1:0][WIDTH-1:0] entry;
  logic [INDEX_W-1:0] head;
  logic [INDEX_W-1:0] tail;
  logic [INDEX_W-1:0] tail_second;
  logic [INDEX_W-1:0] tail_after;
  logic [INDEX_W-1:0] head_after;
  logic take;

  function automatic logic [INDEX_W-1:0] step(logic [INDEX_W-1:0] index);
    return (index == INDEX_W'(DEPTH - 1)) ? '0 : index + 1'b1;
  endfunction

  assign valid = count != '0;
  // Read through a mux of the DEPTH entries, so no index passes the end
  always_comb begin
    data = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (head == INDEX_W'(i)) data = entry[i];
    end
  end
  assign take = pop && valid;

  // Write the second message behind the first
  assign tail_second = push_first ? step(tail) : tail;
  assign tail_after = push_second ? step(tail_second) : tail_second;
  assign head_after = take ? step(head) : head;

  always_ff @(posedge clk) begin
    if (push_first) entry[tail] <= data_first;
    if (push_second) entry[tail_second] <= data_second;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      head  <= '0;
      tail  <= '0;
      count <= '0;
    end else begin
      head  <= head_after;
      tail  <= tail_after;
      count <= count + COUNT_W'(push_first) + COUNT_W'(push_second) - COUNT_W'(take);
    end
  end

endmodule
