// Crossing FIFO proof harness

module lnc_cdc_fifo_formal #(
    parameter int DEPTH = 8,
    parameter int SYNC_STAGES = 2,
    parameter int TAG_W = 5
) (
    input logic wr_clk,
    input logic rd_clk,
    input logic wr_valid,
    input logic rd_ready
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int PTR_W = ADDR_W + 1;

  typedef logic [PTR_W-1:0] pointer_t;

  logic wr_ready;
  logic wr_side_up;
  logic [TAG_W-1:0] wr_data;
  logic rd_valid;
  logic [TAG_W-1:0] rd_data;
  logic rd_side_up;

  // Words written and read, counted in their own domains
  logic [TAG_W-1:0] writes;
  logic [TAG_W-1:0] reads;
  logic wr_started;
  logic rd_started;

  initial begin
    writes = '0;
    reads = '0;
    wr_started = 1'b0;
    rd_started = 1'b0;
  end

  always_ff @(posedge wr_clk) begin
    wr_started <= 1'b1;
  end

  always_ff @(posedge rd_clk) begin
    rd_started <= 1'b1;
  end

  // Start where the reset handshake leaves both sides
  // Both sides are up with every pointer and synchronizer stage cleared, and
  // neither is reset again. Registers change only at an edge, so the state
  // holds until the first one.
  always_comb begin
    if (!wr_started && !rd_started) begin
      assume (u_fifo.wr_ptr == '0 && u_fifo.rd_ptr == '0);
      assume (u_fifo.wr_gray == '0 && u_fifo.rd_gray == '0);
      assume (u_fifo.u_wr_reset_ctrl.req_state == 2'b00 && u_fifo.u_wr_reset_ctrl.up_q);
      assume (u_fifo.u_rd_reset_ctrl.req_state == 2'b00 && u_fifo.u_rd_reset_ctrl.up_q);
      assume (!u_fifo.u_wr_reset_ctrl.local_req && !u_fifo.u_wr_reset_ctrl.local_hold);
      assume (!u_fifo.u_rd_reset_ctrl.local_req && !u_fifo.u_rd_reset_ctrl.local_hold);
      assume (!u_fifo.u_wr_reset_ctrl.local_ack && !u_fifo.u_rd_reset_ctrl.local_ack);
      for (int i = 0; i < SYNC_STAGES; i++) begin
        assume (u_fifo.u_sync_wr_gray.stage[i] == '0 && u_fifo.u_sync_rd_gray.stage[i] == '0);
        assume (!u_fifo.u_wr_reset_ctrl.u_sync_req.stage[i]);
        assume (!u_fifo.u_wr_reset_ctrl.u_sync_ack.stage[i]);
        assume (!u_fifo.u_wr_reset_ctrl.u_sync_hold.stage[i]);
        assume (!u_fifo.u_rd_reset_ctrl.u_sync_req.stage[i]);
        assume (!u_fifo.u_rd_reset_ctrl.u_sync_ack.stage[i]);
        assume (!u_fifo.u_rd_reset_ctrl.u_sync_hold.stage[i]);
      end
    end
  end

  // Write each word's own count as its data
  assign wr_data = writes;

  lnc_cdc_fifo #(
      .WIDTH      (TAG_W),
      .DEPTH      (DEPTH),
      .SYNC_STAGES(SYNC_STAGES)
  ) u_fifo (
      .wr_clk    (wr_clk),
      .wr_rst_n  (1'b1),
      .wr_valid  (wr_valid),
      .wr_ready  (wr_ready),
      .wr_data   (wr_data),
      .wr_side_up(wr_side_up),
      .rd_clk    (rd_clk),
      .rd_rst_n  (1'b1),
      .rd_valid  (rd_valid),
      .rd_ready  (rd_ready),
      .rd_data   (rd_data),
      .rd_side_up(rd_side_up)
  );

  // Count pushes and pops
  always_ff @(posedge wr_clk) begin
    if (u_fifo.wr_push) begin
      writes <= writes + 1'b1;
    end
  end

  always_ff @(posedge rd_clk) begin
    if (u_fifo.rd_pop) begin
      reads <= reads + 1'b1;
    end
  end

  // Convert a Gray pointer to binary
  function automatic pointer_t to_binary(pointer_t value);
    pointer_t result;
    result[PTR_W-1] = value[PTR_W-1];
    for (int i = PTR_W - 2; i >= 0; i--) begin
      result[i] = result[i+1] ^ value[i];
    end
    return result;
  endfunction

  function automatic pointer_t to_gray(pointer_t value);
    return value ^ (value >> 1);
  endfunction

  // Order, overflow and underflow
  // Every word read is the next one written, the reader never passes the
  // writer, and the writer never gets more than DEPTH words ahead.
  pointer_t fill;
  pointer_t wr_lag[SYNC_STAGES];
  pointer_t rd_lag[SYNC_STAGES];
  pointer_t slot;

  assign fill = u_fifo.wr_ptr - u_fifo.rd_ptr;

  always_comb begin
    for (int i = 0; i < SYNC_STAGES; i++) begin
      wr_lag[i] = to_binary(u_fifo.u_sync_wr_gray.stage[i]) - u_fifo.rd_ptr;
      rd_lag[i] = u_fifo.wr_ptr - to_binary(u_fifo.u_sync_rd_gray.stage[i]);
    end
  end

  always_comb begin
    a_order : assert (!rd_valid || (rd_data == reads));
    a_no_overflow : assert (fill <= PTR_W'(DEPTH));
    a_no_underflow : assert (TAG_W'(writes - reads) <= TAG_W'(DEPTH));
    a_count : assert (TAG_W'(writes - reads) == TAG_W'(fill));

    // Inductive strengthening
    // Both handshakes are over, every synchronizer stage holds a pointer that
    // the other side once had, and the stages get older towards the output.
    h_up : assert (wr_side_up && rd_side_up);
    h_wr_idle :
    assert ((u_fifo.u_wr_reset_ctrl.req_state == 2'b00) && !u_fifo.u_wr_reset_ctrl.local_req
        && !u_fifo.u_wr_reset_ctrl.local_hold && u_fifo.u_wr_reset_ctrl.up_q);
    h_rd_idle :
    assert ((u_fifo.u_rd_reset_ctrl.req_state == 2'b00) && !u_fifo.u_rd_reset_ctrl.local_req
        && !u_fifo.u_rd_reset_ctrl.local_hold && u_fifo.u_rd_reset_ctrl.up_q);
    for (int i = 0; i < SYNC_STAGES; i++) begin
      assert (!u_fifo.u_wr_reset_ctrl.u_sync_req.stage[i]);
      assert (!u_fifo.u_wr_reset_ctrl.u_sync_hold.stage[i]);
      assert (!u_fifo.u_rd_reset_ctrl.u_sync_req.stage[i]);
      assert (!u_fifo.u_rd_reset_ctrl.u_sync_hold.stage[i]);
    end
    h_wr_gray : assert (u_fifo.wr_gray == to_gray(u_fifo.wr_ptr));
    h_rd_gray : assert (u_fifo.rd_gray == to_gray(u_fifo.rd_ptr));
    h_wr_count : assert (u_fifo.wr_ptr == PTR_W'(writes));
    h_rd_count : assert (u_fifo.rd_ptr == PTR_W'(reads));
    h_wr_lag_in : assert (wr_lag[0] <= fill);
    h_rd_lag_in : assert (fill <= rd_lag[0]);
    h_rd_lag_out : assert (rd_lag[SYNC_STAGES-1] <= PTR_W'(DEPTH));
    for (int i = 1; i < SYNC_STAGES; i++) begin
      assert (wr_lag[i] <= wr_lag[i-1]);
      assert (rd_lag[i-1] <= rd_lag[i]);
    end
    for (int i = 0; i < DEPTH; i++) begin
      slot = u_fifo.rd_ptr + PTR_W'(i);
      if (PTR_W'(i) < fill) begin
        assert (u_fifo.memory[slot[ADDR_W-1:0]] == TAG_W'(reads + TAG_W'(i)));
      end
    end
  end

  // Reach a full FIFO, a read while full and a wrap
  logic [1:0] wraps;

  initial wraps = '0;

  always_ff @(posedge rd_clk) begin
    if (u_fifo.rd_pop && (u_fifo.rd_ptr[ADDR_W-1:0] == ADDR_W'(DEPTH - 1)) && (wraps != 2'd3)) begin
      wraps <= wraps + 1'b1;
    end
  end

  always_comb begin
    c_full : cover (fill == PTR_W'(DEPTH));
    c_full_read : cover ((fill == PTR_W'(DEPTH)) && rd_valid && rd_ready);
    c_wrap : cover ((wraps == 2'd1) && (fill == '0));
  end

endmodule
