// Event count crossing

module lnc_axi_ni_count_cdc #(
    parameter int WIDTH = 4
) (
    input  logic       src_clk,
    input  logic       src_rst_n,
    input  logic       src_event,
    input  logic       dst_clk,
    input  logic       dst_rst_n,
    output logic [1:0] dst_count
);

  localparam int SYNC_STAGES = 2;

  logic [WIDTH-1:0] src_binary;
  logic [WIDTH-1:0] src_gray;
  logic [WIDTH-1:0] dst_gray;
  logic [WIDTH-1:0] dst_binary;
  logic [WIDTH-1:0] dst_seen;

  function automatic logic [WIDTH-1:0] to_binary(logic [WIDTH-1:0] gray);
    logic [WIDTH-1:0] binary;
    binary[WIDTH-1] = gray[WIDTH-1];
    for (int i = WIDTH - 2; i >= 0; i--) begin
      binary[i] = binary[i+1] ^ gray[i];
    end
    return binary;
  endfunction

  // Count events in Gray code
  always_ff @(posedge src_clk) begin
    if (!src_rst_n) begin
      src_binary <= '0;
      src_gray   <= '0;
    end else if (src_event) begin
      src_binary <= src_binary + WIDTH'(1);
      src_gray   <= (src_binary + WIDTH'(1)) ^ ((src_binary + WIDTH'(1)) >> 1);
    end
  end

  lnc_sync #(
      .WIDTH (WIDTH),
      .STAGES(SYNC_STAGES)
  ) u_sync (
      .clk  (dst_clk),
      .rst_n(dst_rst_n),
      .d    (src_gray),
      .q    (dst_gray)
  );

  // Report the change since the last cycle
  // A reset of the source side alone makes the count jump back, so the
  // difference after it is dropped rather than counted.
  assign dst_binary = to_binary(dst_gray);

  // Take the source count as the base while the synchronizer refills
  // The source side keeps its count through a reset of this side, so counting
  // from zero would count its old events again.
  localparam int SETTLE_CYCLES = SYNC_STAGES + 1;
  logic [1:0] settle_q;

  always_ff @(posedge dst_clk) begin
    if (!dst_rst_n) begin
      settle_q <= '0;
    end else if (settle_q != 2'(SETTLE_CYCLES)) begin
      settle_q <= settle_q + 2'd1;
    end
  end

  always_ff @(posedge dst_clk) begin
    if (!dst_rst_n) begin
      dst_seen  <= '0;
      dst_count <= '0;
    end else if (settle_q != 2'(SETTLE_CYCLES)) begin
      dst_seen  <= dst_binary;
      dst_count <= '0;
    end else begin
      dst_seen  <= dst_binary;
      dst_count <= (WIDTH'(dst_binary - dst_seen) <= WIDTH'(2)) ? 2'(dst_binary - dst_seen) : 2'd0;
    end
  end

endmodule
