// Register APB port, tile side

module lnc_regs_apb #(
    parameter int unsigned ADDR_W = 12,
    parameter int unsigned DATA_W = 32,
    parameter int SYNC_STAGES = 2
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              psel,
    input  logic              penable,
    input  logic              pwrite,
    input  logic [ADDR_W-1:0] paddr,
    input  logic [DATA_W-1:0] pwdata,
    output logic [DATA_W-1:0] prdata,
    output logic              pready,
    output logic              pslverr,
    output logic              irq,
    output logic              xfer_req,
    output logic              xfer_write,
    output logic [ADDR_W-1:0] xfer_addr,
    output logic [DATA_W-1:0] xfer_wdata,
    input  logic              xfer_ack,
    input  logic [DATA_W-1:0] xfer_rdata,
    input  logic              xfer_error,
    input  logic              mesh_irq,
    input  logic              mesh_reset_req,
    input  logic              mesh_reset_ack,
    input  logic              mesh_reset_hold,
    output logic              tile_reset_req,
    output logic              tile_reset_ack,
    output logic              tile_reset_hold
);

  typedef enum logic [1:0] {
    APB_IDLE = 2'd0,
    APB_WAIT = 2'd1,
    APB_DONE = 2'd2
  } apb_state_e;

  apb_state_e state;
  logic access;
  logic side_up;
  logic clear;
  logic ack_sync;
  logic mesh_in_reset;
  logic [DATA_W-1:0] rdata_q;
  logic error_q;
  logic abort;
  logic irq_sync;

  // Reset handshake with the mesh side
  lnc_cdc_reset_ctrl #(
      .SYNC_STAGES(SYNC_STAGES)
  ) u_reset_ctrl (
      .clk        (clk),
      .rst_n      (rst_n),
      .remote_req (mesh_reset_req),
      .remote_ack (mesh_reset_ack),
      .remote_hold(mesh_reset_hold),
      .local_req  (tile_reset_req),
      .local_ack  (tile_reset_ack),
      .local_hold (tile_reset_hold),
      .clear      (clear),
      .side_up    (side_up)
  );

  // See a mesh reset
  // The mesh reset request is stretched until this side answers it, so a
  // reset of a single mesh cycle is seen here as well.
  lnc_sync #(
      .STAGES(SYNC_STAGES)
  ) u_sync_mesh_reset (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (mesh_reset_req),
      .q    (mesh_in_reset)
  );

  lnc_sync #(
      .STAGES(SYNC_STAGES)
  ) u_sync_ack (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (xfer_ack),
      .q    (ack_sync)
  );

  lnc_sync #(
      .STAGES(SYNC_STAGES)
  ) u_sync_irq (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (mesh_irq),
      .q    (irq_sync)
  );

  assign access = psel && penable;
  assign abort  = mesh_in_reset || clear || !side_up;

  // Step the access
  // The transfer flops are loaded only when a request starts and are not
  // reset, so a tile reset leaves them stable while the mesh side may still
  // sample them, and a write is performed whole or not at all.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= APB_IDLE;
      xfer_req <= 1'b0;
      rdata_q <= '0;
      error_q <= 1'b0;
    end else begin
      case (state)
        APB_IDLE: begin
          if (access && mesh_in_reset) begin
            state   <= APB_DONE;
            rdata_q <= '0;
            error_q <= 1'b1;
          end else if (access && side_up && !ack_sync) begin
            state <= APB_WAIT;
            xfer_req <= 1'b1;
          end
        end
        APB_WAIT: begin
          if (abort) begin
            state <= APB_DONE;
            xfer_req <= 1'b0;
            rdata_q <= '0;
            error_q <= 1'b1;
          end else if (ack_sync) begin
            state <= APB_DONE;
            xfer_req <= 1'b0;
            rdata_q <= xfer_rdata;
            error_q <= xfer_error;
          end
        end
        default: begin
          state <= APB_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state == APB_IDLE && access && !mesh_in_reset && side_up && !ack_sync) begin
      xfer_write <= pwrite;
      xfer_addr  <= paddr;
      xfer_wdata <= pwdata;
    end
  end

  // Answer for one cycle
  assign pready  = (state == APB_DONE) && rst_n;
  assign pslverr = pready && error_q;
  assign prdata  = rdata_q;
  assign irq     = irq_sync && rst_n;

endmodule
