// Response buffer with in-order space reclaim

module lnc_axi_ni_rob #(
    parameter int WIDTH = 66,
    parameter int DEPTH = 512,
    parameter int REGIONS = 64,
    localparam int ADDR_W = $clog2(DEPTH),
    localparam int REGION_W = $clog2(REGIONS),
    localparam int BEATS_W = lnc_ni_pkg::BEAT_COUNT_W
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic [ BEATS_W-1:0] reserve_beats,
    output logic                reserve_ok,
    input  logic                reserve_fire,
    output logic [  ADDR_W-1:0] reserve_base,
    output logic [REGION_W-1:0] reserve_region,
    input  logic                free_valid,
    input  logic [REGION_W-1:0] free_region,
    input  logic                wr_en,
    input  logic [  ADDR_W-1:0] wr_addr,
    input  logic [   WIDTH-1:0] wr_data,
    input  logic                rd_en,
    input  logic [  ADDR_W-1:0] rd_addr,
    output logic [   WIDTH-1:0] rd_data
);

  localparam int USED_W = ADDR_W + 1;
  localparam int REGION_COUNT_W = REGION_W + 1;

  logic [USED_W-1:0] room;
  logic [ADDR_W-1:0] tail_addr;
  logic [REGION_W-1:0] head_region;
  logic [REGION_W-1:0] tail_region;
  logic [REGION_COUNT_W-1:0] regions_used;
  logic [BEATS_W-1:0] region_beats[REGIONS];
  logic [REGIONS-1:0] freed;
  logic reclaim;
  logic [USED_W-1:0] reclaim_beats;

  // Check space
  // The free beats are kept instead of the used ones, so the check is one
  // compare of two registers with no adder in front.
  assign reserve_ok = (USED_W'(reserve_beats) <= room) &&
                      (regions_used != REGION_COUNT_W'(REGIONS));
  assign reserve_base = tail_addr;
  assign reserve_region = tail_region;

  // Reclaim the oldest region once freed
  assign reclaim = (regions_used != '0) && freed[head_region];
  assign reclaim_beats = reclaim ? USED_W'(region_beats[head_region]) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      room <= USED_W'(DEPTH);
      tail_addr <= '0;
      head_region <= '0;
      tail_region <= '0;
      regions_used <= '0;
      freed <= '0;
    end else begin
      room <= room - (reserve_fire ? USED_W'(reserve_beats) : '0) + reclaim_beats;
      regions_used <= regions_used + REGION_COUNT_W'(reserve_fire) - REGION_COUNT_W'(reclaim);
      if (reserve_fire) begin
        tail_addr   <= tail_addr + ADDR_W'(reserve_beats);
        tail_region <= tail_region + REGION_W'(1);
      end
      if (reclaim) begin
        head_region <= head_region + REGION_W'(1);
      end
      for (int r = 0; r < REGIONS; r++) begin
        if (free_valid && (free_region == REGION_W'(r))) begin
          freed[r] <= 1'b1;
        end else if (reclaim && (head_region == REGION_W'(r))) begin
          freed[r] <= 1'b0;
        end
      end
    end
  end

  // Record region sizes
  always_ff @(posedge clk) begin
    if (reserve_fire) begin
      region_beats[tail_region] <= reserve_beats;
    end
  end

  // Beat storage
  lnc_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

endmodule
