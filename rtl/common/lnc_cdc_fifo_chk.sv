// Asynchronous FIFO checker

module lnc_cdc_fifo_chk #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 8,
    parameter int PTR_W = 4
) (
    input logic             wr_clk,
    input logic             wr_rst_n,
    input logic             wr_valid,
    input logic             wr_ready,
    input logic [WIDTH-1:0] wr_data,
    input logic             wr_side_up,
    input logic             wr_push,
    input logic [PTR_W-1:0] wr_ptr,
    input logic [PTR_W-1:0] rd_ptr_sync,
    input logic             rd_clk,
    input logic             rd_rst_n,
    input logic             rd_valid,
    input logic             rd_ready,
    input logic [WIDTH-1:0] rd_data,
    input logic             rd_side_up,
    input logic             rd_pop,
    input logic [PTR_W-1:0] rd_ptr,
    input logic [PTR_W-1:0] wr_ptr_sync
);

  bit wr_seen_reset;
  bit wr_armed;
  bit rd_seen_reset;
  bit rd_armed;

  // Arm the side-up checks once each side has been reset
  // A side that has never been reset holds random state, and the flops that
  // sample its reset read random values before their first edge, so its first
  // side_up can be high with any pointer. The flags start from an initial
  // value for that reason.
  initial begin
    wr_seen_reset = 1'b0;
    wr_armed = 1'b0;
    rd_seen_reset = 1'b0;
    rd_armed = 1'b0;
  end

  always @(posedge wr_clk) begin
    if (!wr_rst_n) begin
      wr_seen_reset <= 1'b1;
    end
    wr_armed <= wr_seen_reset;
  end

  always @(posedge rd_clk) begin
    if (!rd_rst_n) begin
      rd_seen_reset <= 1'b1;
    end
    rd_armed <= rd_seen_reset;
  end

  // Write side
  a_wr_known :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) !$isunknown({wr_ready, wr_side_up}))
  else $error("unknown write ready or side up");

  a_wr_push_ready :
  assert property (@(posedge wr_clk) wr_push |-> wr_ready)
  else $error("write taken while not ready");

  a_wr_ready_up :
  assert property (@(posedge wr_clk) wr_ready |-> wr_side_up && wr_rst_n)
  else $error("write ready while the write side is down");

  a_wr_held :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n)
                   wr_valid && !wr_ready && wr_side_up |=> wr_valid && $stable(
      wr_data
  ) || !wr_side_up)
  else $error("write valid or data changed before ready");

  a_wr_no_overflow :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n)
                   wr_side_up |-> PTR_W'(wr_ptr - rd_ptr_sync) <= PTR_W'(DEPTH))
  else $error("write pointer %0d ran past read pointer %0d", wr_ptr, rd_ptr_sync);

  a_wr_up_empty :
  assert property (@(posedge wr_clk) disable iff (!wr_armed) $rose(wr_side_up) |-> (wr_ptr == '0))
  else $error("write side came up with pointer %0d", wr_ptr);

  // Read side
  a_rd_known :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) !$isunknown({rd_valid, rd_side_up}))
  else $error("unknown read valid or side up");

  a_rd_pop_valid :
  assert property (@(posedge rd_clk) rd_pop |-> rd_valid)
  else $error("read taken while not valid");

  a_rd_valid_up :
  assert property (@(posedge rd_clk) rd_valid |-> rd_side_up && rd_rst_n)
  else $error("read valid while the read side is down");

  a_rd_held :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n)
                   rd_valid && !rd_ready |=> rd_valid && $stable(
      rd_data
  ) || !rd_side_up)
  else $error("read valid or data changed before ready");

  a_rd_data_known :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) rd_valid |-> !$isunknown(rd_data))
  else $error("unknown read data under valid");

  a_rd_no_underflow :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n)
                   rd_side_up |-> PTR_W'(wr_ptr_sync - rd_ptr) <= PTR_W'(DEPTH))
  else $error("read pointer %0d ran past write pointer %0d", rd_ptr, wr_ptr_sync);

  a_rd_up_empty :
  assert property (@(posedge rd_clk) disable iff (!rd_armed) $rose(rd_side_up) |-> (rd_ptr == '0))
  else $error("read side came up with pointer %0d", rd_ptr);

  // Order across the crossing
  // The queue holds the words written since it was last armed. A reset of
  // either side disarms it, because words written around a reset may be read
  // or dropped. It is armed again, empty, when both sides are up and the
  // pointers meet.
  logic [WIDTH-1:0] model_queue[$];
  logic [WIDTH-1:0] model_front;
  int unsigned model_count;
  bit model_armed;

  initial begin
    model_front = '0;
    model_count = 0;
    model_armed = 1'b0;
  end

  function automatic void model_sample();
    model_count = model_queue.size();
    model_front = (model_count != 0) ? model_queue[0] : '0;
  endfunction

  always @(posedge wr_clk) begin
    if (!wr_rst_n) begin
      model_armed = 1'b0;
      model_queue.delete();
    end else if (!model_armed && wr_side_up && rd_side_up && (wr_ptr == rd_ptr)) begin
      model_armed = 1'b1;
      model_queue.delete();
    end
    if (wr_push && model_armed) begin
      model_queue.push_back(wr_data);
    end
    model_sample();
  end

  always @(posedge rd_clk) begin
    if (!rd_rst_n) begin
      model_armed = 1'b0;
      model_queue.delete();
    end
    if (rd_pop && model_armed && (model_count != 0)) begin
      void'(model_queue.pop_front());
    end
    model_sample();
  end

  a_rd_order :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n)
      rd_pop && model_armed |-> (model_count != 0) && (rd_data == model_front))
  else
    $error(
        "read %h, expected the oldest word written %h (%0d owed)",
        $sampled(
            rd_data
        ),
        $sampled(
            model_front
        ),
        $sampled(
            model_count
        )
    );

  // Fill of the true pointers while both sides are up
  a_wr_fill :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n)
      wr_side_up && rd_side_up |-> PTR_W'(wr_ptr - rd_ptr) <= PTR_W'(DEPTH))
  else
    $error(
        "%0d words between write pointer %0d and read pointer %0d",
        PTR_W'(wr_ptr - rd_ptr),
        wr_ptr,
        rd_ptr
    );

  a_rd_fill :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n)
      wr_side_up && rd_side_up |-> PTR_W'(wr_ptr - rd_ptr) <= PTR_W'(DEPTH))
  else
    $error(
        "%0d words between write pointer %0d and read pointer %0d",
        PTR_W'(wr_ptr - rd_ptr),
        wr_ptr,
        rd_ptr
    );

endmodule
