// Reset handshake for one side of a clock crossing

module lnc_cdc_reset_ctrl #(
    parameter int SYNC_STAGES = 2
) (
    input  logic clk,
    input  logic rst_n,
    input  logic remote_req,
    input  logic remote_ack,
    input  logic remote_hold,
    output logic local_req,
    output logic local_ack,
    output logic local_hold,
    output logic clear,
    output logic side_up
);

  typedef enum logic [1:0] {
    REQ_IDLE  = 2'b00,
    REQ_RAISE = 2'b01,
    REQ_DROP  = 2'b10
  } req_state_t;

  req_state_t req_state;
  req_state_t req_state_next;
  logic remote_req_sync;
  logic remote_ack_sync;
  logic remote_hold_sync;
  logic remote_busy;
  logic up_q;

  // Synchronize the other side's handshake
  // These stages are never reset, because a reset of this side must not fake a
  // low acknowledge from the other one.
  lnc_sync #(
      .STAGES(SYNC_STAGES)
  ) u_sync_req (
      .clk  (clk),
      .rst_n(1'b1),
      .d    (remote_req),
      .q    (remote_req_sync)
  );

  lnc_sync #(
      .STAGES(SYNC_STAGES)
  ) u_sync_ack (
      .clk  (clk),
      .rst_n(1'b1),
      .d    (remote_ack),
      .q    (remote_ack_sync)
  );

  lnc_sync #(
      .STAGES(SYNC_STAGES)
  ) u_sync_hold (
      .clk  (clk),
      .rst_n(1'b1),
      .d    (remote_hold),
      .q    (remote_hold_sync)
  );

  // Step the request of this side
  // A new reset may find the acknowledge of the last request still high and
  // take it as the answer. That is safe because the other side stays down
  // while the hold level is high, and it cleared its pointer when it answered.
  always_comb begin
    req_state_next = req_state;
    if (!rst_n) begin
      req_state_next = REQ_RAISE;
    end else begin
      case (req_state)
        REQ_RAISE: begin
          if (remote_ack_sync) begin
            req_state_next = REQ_DROP;
          end
        end
        REQ_DROP: begin
          if (!remote_ack_sync) begin
            req_state_next = REQ_IDLE;
          end
        end
        default: begin
          req_state_next = REQ_IDLE;
        end
      endcase
    end
  end

  // Register state and the levels sent across
  always_ff @(posedge clk) begin
    req_state  <= req_state_next;
    local_req  <= (req_state_next == REQ_RAISE);
    local_hold <= (req_state_next != REQ_IDLE);
  end

  // Answer the other side's request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      local_ack <= 1'b0;
    end else begin
      local_ack <= remote_req_sync;
    end
  end

  // Clear pointers while the other side is known to be down
  assign clear = remote_req_sync || ((req_state == REQ_RAISE) && remote_ack_sync);

  // Come up once both handshakes are over
  // The hold level keeps this side down while the other one is in reset or
  // still in its own handshake, which its request alone does not show. It
  // falls at least two synchronizer delays after the other side cleared its
  // pointer, so no stale pointer is left in the stages by then.
  assign remote_busy = remote_req_sync || remote_hold_sync;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      up_q <= 1'b0;
    end else begin
      up_q <= (req_state == REQ_IDLE) && !remote_busy;
    end
  end

  assign side_up = up_q && rst_n && !remote_busy;

endmodule
