// Register block checker

module lnc_regs_chk #(
    parameter int unsigned ADDR_W = 12,
    parameter int unsigned DATA_W = 32
) (
    input logic              clk_tile,
    input logic              rst_tile_n,
    input logic              psel,
    input logic              penable,
    input logic              pwrite,
    input logic [ADDR_W-1:0] paddr,
    input logic [DATA_W-1:0] pwdata,
    input logic [DATA_W-1:0] prdata,
    input logic              pready,
    input logic              pslverr,
    input logic              irq,
    input logic              xfer_req,
    input logic              xfer_write,
    input logic [ADDR_W-1:0] xfer_addr,
    input logic [DATA_W-1:0] xfer_wdata,
    input logic              clk_mesh,
    input logic              rst_mesh_n,
    input logic              xfer_ack,
    input logic [DATA_W-1:0] xfer_rdata,
    input logic              xfer_error,
    input logic              bus_valid,
    input logic              bus_ready,
    input logic              bus_write,
    input logic [ADDR_W-1:0] bus_addr,
    input logic [DATA_W-1:0] bus_wdata,
    input logic [       2:0] k_distance
);

  localparam logic [2:0] K_MAX = 3'd4;

  bit tile_seen_reset;
  bit tile_armed;
  bit mesh_seen_reset;
  bit mesh_armed;

  // Arm a cycle after each side has been reset
  // The flags start from an initial value, because a random start state would
  // arm the stability checks before the first reset. The extra cycle gives
  // $stable a sampled value to compare with. The PREADY checks wait as well,
  // because the synchronized reset of the block reads random values until its
  // first clock edge, and PREADY follows the random state until then.
  initial begin
    tile_seen_reset = 1'b0;
    tile_armed = 1'b0;
    mesh_seen_reset = 1'b0;
    mesh_armed = 1'b0;
  end

  always @(posedge clk_tile) begin
    if (!rst_tile_n) begin
      tile_seen_reset <= 1'b1;
    end
    tile_armed <= tile_seen_reset;
  end

  always @(posedge clk_mesh) begin
    if (!rst_mesh_n) begin
      mesh_seen_reset <= 1'b1;
    end
    mesh_armed <= mesh_seen_reset;
  end

  // APB slave
  a_pready_known :
  assert property (@(posedge clk_tile) disable iff (!rst_tile_n) !$isunknown({pready, pslverr}))
  else $error("unknown PREADY or PSLVERR");

  a_pready_in_access :
  assert property (@(posedge clk_tile) disable iff (!tile_armed) pready |-> psel && penable)
  else $error("PREADY outside an access phase");

  a_pready_pulse :
  assert property (@(posedge clk_tile) disable iff (!tile_armed) pready |=> !pready)
  else $error("PREADY held past one cycle");

  a_pslverr_with_ready :
  assert property (@(posedge clk_tile) disable iff (!tile_armed) pslverr |-> pready)
  else $error("PSLVERR without PREADY");

  a_quiet_in_reset :
  assert property (@(posedge clk_tile) !rst_tile_n |-> !pready && !irq)
  else $error("PREADY or irq during the tile reset");

  a_error_reads_zero :
  assert property (@(posedge clk_tile) disable iff (!rst_tile_n) pslverr |-> prdata == '0)
  else $error("PSLVERR with read data %h", prdata);

  // APB master
  a_access_after_setup :
  assert property (@(posedge clk_tile) disable iff (!rst_tile_n)
                   psel && !penable |=> psel && penable)
  else $error("setup phase not followed by an access phase");

  a_access_held :
  assert property (@(posedge clk_tile) disable iff (!rst_tile_n)
                   psel && penable && !pready |=> psel && penable && $stable(
      {pwrite, paddr, pwdata}
  ))
  else $error("access changed before PREADY");

  // Transfer held while the mesh side may sample it
  // This holds across a tile reset, which is what keeps a write whole.
  a_xfer_stable :
  assert property (@(posedge clk_tile) disable iff (!tile_armed) !$stable(
      {xfer_write, xfer_addr, xfer_wdata}
  ) |-> $rose(
      xfer_req
  ))
  else $error("transfer changed without a new request");

  a_req_known :
  assert property (@(posedge clk_tile) disable iff (!rst_tile_n) !$isunknown(xfer_req))
  else $error("unknown transfer request");

  // Mesh side
  a_ack_after_access :
  assert property (@(posedge clk_mesh) disable iff (!rst_mesh_n) $rose(
      xfer_ack
  ) |-> $past(
      bus_valid
  ))
  else $error("acknowledge without an access");

  a_response_stable :
  assert property (@(posedge clk_mesh) disable iff (!mesh_armed) !$stable(
      {xfer_rdata, xfer_error}
  ) |-> $rose(
      xfer_ack
  ))
  else $error("response changed without a new acknowledge");

  a_access_once :
  assert property (@(posedge clk_mesh) disable iff (!rst_mesh_n) bus_valid |=> !bus_valid)
  else $error("one request performed twice");

  a_k_range :
  assert property (@(posedge clk_mesh) disable iff (!rst_mesh_n) k_distance <= K_MAX)
  else $error("K is %0d", k_distance);

  lnc_vr_chk #(
      .WIDTH(1 + ADDR_W + DATA_W)
  ) u_bus_chk (
      .clk  (clk_mesh),
      .rst_n(rst_mesh_n),
      .valid(bus_valid),
      .ready(bus_ready),
      .data ({bus_write, bus_addr, bus_wdata})
  );

endmodule
