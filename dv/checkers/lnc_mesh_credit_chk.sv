// Credit invariant across every link of the mesh testbench

module lnc_mesh_credit_chk #(
    parameter int unsigned MESH_X  = 4,
    parameter int unsigned MESH_Y  = 4,
    parameter int unsigned NUM_VC  = lnc_pkg::NUM_VC_DEFAULT,
    parameter int unsigned NUM_RVC = lnc_pkg::NUM_RVC_DEFAULT
) (
    input logic clk,
    input logic rst_n
);
  import lnc_pkg::*;

  localparam int unsigned NVC = NUM_CLASSES * (NUM_VC + NUM_RVC);

  // Sum the failures of every link for the testbench summary
  int unsigned failures;
  int unsigned link_failures[MESH_Y][MESH_X][NUM_MESH_PORTS];

  always_comb begin
    failures = 0;
    for (int y = 0; y < MESH_Y; y++) begin
      for (int x = 0; x < MESH_X; x++) begin
        for (int m = 0; m < NUM_MESH_PORTS; m++) begin
          failures += link_failures[y][x][m];
        end
      end
    end
  end

  // Run the slot test in every router when the test asks for it
  // The mesh testbench ties the configuration to its reset value, so the
  // period given by +bist_period is forced onto every router's input.
  mesh_cfg_t bist_cfg;
  int bist_period;
  bit bist_on;
  int takes;

  initial begin
    takes = 0;
    bist_on = $value$plusargs("bist_period=%d", bist_period) != 0;
    bist_cfg = MESH_CFG_RESET;
    bist_cfg.bist_enable = bist_on;
    bist_cfg.bist_period = 16'(bist_period);
    if (bist_on) $display("slot test on in every router, period %0d", bist_period);
  end

  // Break sideband flops of the first router's east pool when the test asks for it
  // Slots 0 to FAULT_SLOTS - 1 get one stuck bit each in their first sideband
  // copy, which the vote hides from traffic, so the slot test alone finds them.
  // Their retirements raise slot events, which the mesh testbench otherwise
  // counts as errors at that tile.
  localparam int unsigned FAULT_SLOTS = 6;

  bit faults_on;
  int retired_east;

  initial begin
    faults_on = $test$plusargs("bist_faults");
    retired_east = 0;
    if (faults_on) begin
      $display("slot test: stuck sideband bits in slots 0 to %0d of router (0,0) east",
               FAULT_SLOTS - 1);
      $assertoff(0, tb_mesh.g_row[0].g_col[0].a_slots_clean);
    end
  end

  for (genvar s = 0; s < FAULT_SLOTS; s++) begin : g_fault
    initial begin
      #0;
      if (faults_on) begin
        force tb_mesh.g_row[0].g_col[0].u_router.g_input[PORT_EAST].u_ibuf.side_q[s][2] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && tb_mesh.g_row[0].g_col[0].u_router.g_input[PORT_EAST].u_ibuf.u_pool.retire_done) begin
      retired_east++;
    end
  end

  final begin
    if (faults_on) begin
      $display("slot test: %0d slots retired at router (0,0) east", retired_east);
      if (retired_east != FAULT_SLOTS)
        $error("slot test retired %0d of %0d broken slots", retired_east, FAULT_SLOTS);
    end
  end

  // Count the slots taken for a test in the first router's east port
  always @(posedge clk) begin
    if (rst_n && tb_mesh.g_row[0].g_col[0].u_router.g_input[PORT_EAST].u_ibuf.u_pool.take_done) begin
      takes++;
    end
  end

  final begin
    if (bist_on) $display("slot test: %0d slots taken at router (0,0) east", takes);
  end

  for (genvar y = 0; y < MESH_Y; y++) begin : g_bist_row
    for (genvar x = 0; x < MESH_X; x++) begin : g_bist_col
      initial begin
        #0;
        if (bist_on) force tb_mesh.g_row[y].g_col[x].u_router.cfg = bist_cfg;
      end
    end
  end

  // Place one checker per link direction, at its sending router
  // Mesh index m of a router is router port m + 1, and the receiver takes the
  // link on its opposite port.
  for (genvar y = 0; y < MESH_Y; y++) begin : g_row
    for (genvar x = 0; x < MESH_X; x++) begin : g_col
      for (genvar m = 0; m < NUM_MESH_PORTS; m++) begin : g_link
        localparam int NEIGHBOR_X = (m == 1) ? x + 1 : (m == 3) ? x - 1 : x;
        localparam int NEIGHBOR_Y = (m == 0) ? y - 1 : (m == 2) ? y + 1 : y;
        localparam int OUT_PORT = m + 1;
        localparam int IN_PORT = (m + 2) % NUM_MESH_PORTS + 1;

        if (NEIGHBOR_X >= 0 && NEIGHBOR_X < MESH_X && NEIGHBOR_Y >= 0 && NEIGHBOR_Y < MESH_Y)
        begin : g_neighbor
          logic [NVC-1:0] granted;
          logic [NVC-1:0] returned;
          logic [NVC-1:0] grown;
          logic [NVC-1:0] given;
          logic [NVC-1:0][DEPTH_W-1:0] counter;
          logic [NVC-1:0] written;
          logic [NVC-1:0][DEPTH_W-1:0] occupied;
          logic [NVC-1:0][DEPTH_W-1:0] depth;
          credit_msg_t message;
          logic yield_valid;
          logic [VC_W-1:0] yield_vc;
          logic enable;

          // Reach into the two routers
          for (genvar v = 0; v < NVC; v++) begin : g_vc
            assign granted[v] = tb_mesh.g_row[y].g_col[x].u_router.u_xbar.g_out[OUT_PORT].u_out.g_vc[v].granted;
            assign returned[v] = tb_mesh.g_row[y].g_col[x].u_router.u_xbar.g_out[OUT_PORT].u_out.g_vc[v].returned;
            assign grown[v] = tb_mesh.g_row[y].g_col[x].u_router.u_xbar.g_out[OUT_PORT].u_out.g_vc[v].grow;
            assign given[v] = tb_mesh.g_row[y].g_col[x].u_router.u_xbar.g_out[OUT_PORT].u_out.g_vc[v].give;
          end

          assign counter = tb_mesh.g_row[y].g_col[x].u_router.u_xbar.g_out[OUT_PORT].u_out.counter;
          assign written = tb_mesh.g_row[NEIGHBOR_Y].g_col[NEIGHBOR_X].u_router.g_input[IN_PORT].u_ibuf.write_valid;
          assign occupied = tb_mesh.g_row[NEIGHBOR_Y].g_col[NEIGHBOR_X].u_router.g_input[IN_PORT].u_ibuf.count;
          assign depth = tb_mesh.g_row[NEIGHBOR_Y].g_col[NEIGHBOR_X].u_router.g_input[IN_PORT].u_ibuf.depth;
          assign message = tb_mesh.g_row[NEIGHBOR_Y].g_col[NEIGHBOR_X].u_router.g_input[IN_PORT].u_ibuf.credit_msg;
          assign yield_valid = tb_mesh.g_row[NEIGHBOR_Y].g_col[NEIGHBOR_X].u_router.g_input[IN_PORT].u_ibuf.yield_valid;
          assign yield_vc = tb_mesh.g_row[NEIGHBOR_Y].g_col[NEIGHBOR_X].u_router.g_input[IN_PORT].u_ibuf.yield_vc;

          // Stop checking a link once either end declares it dead
          assign enable = !tb_mesh.link_dead[y*MESH_X+x][m]
              && !tb_mesh.link_dead[NEIGHBOR_Y*MESH_X+NEIGHBOR_X][(m+2)%NUM_MESH_PORTS];

          lnc_credit_link_chk #(
              .NVC (NVC),
              .LINK($sformatf("link (%0d,%0d) port %0d", x, y, OUT_PORT))
          ) u_chk (
              .clk        (clk),
              .rst_n      (rst_n),
              .enable     (enable),
              .granted    (granted),
              .returned   (returned),
              .grown      (grown),
              .given      (given),
              .counter    (counter),
              .written    (written),
              .occupied   (occupied),
              .depth      (depth),
              .message    (message),
              .yield_valid(yield_valid),
              .yield_vc   (yield_vc)
          );

          assign link_failures[y][x][m] = u_chk.failures;
        end else begin : g_edge
          assign link_failures[y][x][m] = 0;
        end
      end
    end
  end

endmodule
