// Register access, mesh side of the crossing

module lnc_regs_mesh #(
    parameter int unsigned ADDR_W = 12,
    parameter int unsigned DATA_W = 32,
    parameter int SYNC_STAGES = 2
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          xfer_req,
    input  logic                          xfer_write,
    input  logic             [ADDR_W-1:0] xfer_addr,
    input  logic             [DATA_W-1:0] xfer_wdata,
    output logic                          xfer_ack,
    output logic             [DATA_W-1:0] xfer_rdata,
    output logic                          xfer_error,
    input  logic                          tile_reset_req,
    input  logic                          tile_reset_ack,
    input  logic                          tile_reset_hold,
    output logic                          mesh_reset_req,
    output logic                          mesh_reset_ack,
    output logic                          mesh_reset_hold,
           lnc_reg_if.master              bus
);

  logic side_up;
  logic clear;
  logic req_sync;

  // Reset handshake with the tile side
  lnc_cdc_reset_ctrl #(
      .SYNC_STAGES(SYNC_STAGES)
  ) u_reset_ctrl (
      .clk        (clk),
      .rst_n      (rst_n),
      .remote_req (tile_reset_req),
      .remote_ack (tile_reset_ack),
      .remote_hold(tile_reset_hold),
      .local_req  (mesh_reset_req),
      .local_ack  (mesh_reset_ack),
      .local_hold (mesh_reset_hold),
      .clear      (clear),
      .side_up    (side_up)
  );

  lnc_sync #(
      .STAGES(SYNC_STAGES)
  ) u_sync_req (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (xfer_req),
      .q    (req_sync)
  );

  // Perform a new request once
  // Address and data have been stable since the request rose, because the
  // tile side loads them only when it raises a request.
  assign bus.valid = req_sync && !xfer_ack && side_up;
  assign bus.write = xfer_write;
  assign bus.addr  = xfer_addr;
  assign bus.wdata = xfer_wdata;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      xfer_ack <= 1'b0;
    end else if (bus.valid && bus.ready) begin
      xfer_ack <= 1'b1;
    end else if (!req_sync) begin
      xfer_ack <= 1'b0;
    end
  end

  // Hold the response until the next access
  // It is not reset, because the tile side can still see the acknowledge of an
  // access that a mesh reset has just cleared and will take the response then.
  always_ff @(posedge clk) begin
    if (bus.valid && bus.ready) begin
      xfer_rdata <= bus.rdata;
      xfer_error <= bus.error;
    end
  end

endmodule
