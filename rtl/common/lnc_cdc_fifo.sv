// Asynchronous FIFO with Gray pointers

module lnc_cdc_fifo #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 8,
    parameter int SYNC_STAGES = 2
) (
    input  logic             wr_clk,
    input  logic             wr_rst_n,
    input  logic             wr_valid,
    output logic             wr_ready,
    input  logic [WIDTH-1:0] wr_data,
    output logic             wr_side_up,
    input  logic             rd_clk,
    input  logic             rd_rst_n,
    output logic             rd_valid,
    input  logic             rd_ready,
    output logic [WIDTH-1:0] rd_data,
    output logic             rd_side_up
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int PTR_W = ADDR_W + 1;

  typedef logic [PTR_W-1:0] pointer_t;

  logic [WIDTH-1:0] memory[DEPTH];

  logic wr_req;
  logic wr_ack;
  logic wr_hold;
  logic wr_clear;
  logic wr_push;
  pointer_t wr_ptr;
  pointer_t wr_ptr_next;
  pointer_t wr_gray;
  pointer_t rd_gray_sync;
  pointer_t rd_ptr_sync;
  logic full;

  logic rd_req;
  logic rd_ack;
  logic rd_hold;
  logic rd_clear;
  logic rd_pop;
  pointer_t rd_ptr;
  pointer_t rd_ptr_next;
  pointer_t rd_gray;
  pointer_t wr_gray_sync;
  pointer_t wr_ptr_sync;
  logic empty;

  // Refuse a depth that Gray pointers cannot wrap
  if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin : g_depth_check
    $error("lnc_cdc_fifo DEPTH %0d is not a power of two of at least 2", DEPTH);
  end

  // Convert between binary and Gray
  function automatic pointer_t to_gray(pointer_t value);
    return value ^ (value >> 1);
  endfunction

  function automatic pointer_t to_binary(pointer_t value);
    pointer_t result;
    result[PTR_W-1] = value[PTR_W-1];
    for (int i = PTR_W - 2; i >= 0; i--) begin
      result[i] = result[i+1] ^ value[i];
    end
    return result;
  endfunction

  // Write side reset handshake
  lnc_cdc_reset_ctrl #(
      .SYNC_STAGES(SYNC_STAGES)
  ) u_wr_reset_ctrl (
      .clk        (wr_clk),
      .rst_n      (wr_rst_n),
      .remote_req (rd_req),
      .remote_ack (rd_ack),
      .remote_hold(rd_hold),
      .local_req  (wr_req),
      .local_ack  (wr_ack),
      .local_hold (wr_hold),
      .clear      (wr_clear),
      .side_up    (wr_side_up)
  );

  // Read side reset handshake
  lnc_cdc_reset_ctrl #(
      .SYNC_STAGES(SYNC_STAGES)
  ) u_rd_reset_ctrl (
      .clk        (rd_clk),
      .rst_n      (rd_rst_n),
      .remote_req (wr_req),
      .remote_ack (wr_ack),
      .remote_hold(wr_hold),
      .local_req  (rd_req),
      .local_ack  (rd_ack),
      .local_hold (rd_hold),
      .clear      (rd_clear),
      .side_up    (rd_side_up)
  );

  // Synchronize Gray pointers
  lnc_sync #(
      .WIDTH (PTR_W),
      .STAGES(SYNC_STAGES)
  ) u_sync_rd_gray (
      .clk  (wr_clk),
      .rst_n(1'b1),
      .d    (rd_gray),
      .q    (rd_gray_sync)
  );

  lnc_sync #(
      .WIDTH (PTR_W),
      .STAGES(SYNC_STAGES)
  ) u_sync_wr_gray (
      .clk  (rd_clk),
      .rst_n(1'b1),
      .d    (wr_gray),
      .q    (wr_gray_sync)
  );

  assign rd_ptr_sync = to_binary(rd_gray_sync);
  assign wr_ptr_sync = to_binary(wr_gray_sync);

  // Accept writes while not full
  assign full = (wr_ptr[ADDR_W] != rd_ptr_sync[ADDR_W]) &&
                (wr_ptr[ADDR_W-1:0] == rd_ptr_sync[ADDR_W-1:0]);
  assign wr_ready = wr_side_up && !full;
  assign wr_push = wr_valid && wr_ready;
  assign wr_ptr_next = wr_ptr + PTR_W'(wr_push);

  always_ff @(posedge wr_clk) begin
    if (wr_push) begin
      memory[wr_ptr[ADDR_W-1:0]] <= wr_data;
    end
  end

  always_ff @(posedge wr_clk) begin
    if (!wr_rst_n || wr_clear) begin
      wr_ptr <= '0;
    end else begin
      wr_ptr <= wr_ptr_next;
    end
  end

  // Publish the write pointer
  // The published copy holds its value through a local reset and is cleared
  // only while the other side is known to be down, because a jump of several
  // bits would be misread by a side still using it.
  always_ff @(posedge wr_clk) begin
    if (wr_clear) begin
      wr_gray <= '0;
    end else if (wr_side_up) begin
      wr_gray <= to_gray(wr_ptr_next);
    end
  end

  // Offer reads while not empty
  assign empty = (rd_ptr == wr_ptr_sync);
  assign rd_valid = rd_side_up && !empty;
  assign rd_pop = rd_valid && rd_ready;
  assign rd_ptr_next = rd_ptr + PTR_W'(rd_pop);
  assign rd_data = memory[rd_ptr[ADDR_W-1:0]];

  always_ff @(posedge rd_clk) begin
    if (!rd_rst_n || rd_clear) begin
      rd_ptr <= '0;
    end else begin
      rd_ptr <= rd_ptr_next;
    end
  end

  // Publish the read pointer
  always_ff @(posedge rd_clk) begin
    if (rd_clear) begin
      rd_gray <= '0;
    end else if (rd_side_up) begin
      rd_gray <= to_gray(rd_ptr_next);
    end
  end

endmodule
