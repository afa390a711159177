// Credit checkers of every mesh link

  // Check the credit invariant of every link in both directions
  // The including module defines LNC_CREDIT_ROUTER(y, x), LNC_CREDIT_CLK,
  // LNC_CREDIT_RST_N and LNC_CREDIT_NVC and has MESH_X and MESH_Y in scope.
  // Mesh index m of a router is router port m + 1, and the receiver takes the
  // link on its opposite port.
  for (genvar y = 0; y < MESH_Y; y++) begin : g_credit_row
    for (genvar x = 0; x < MESH_X; x++) begin : g_credit_column
      for (genvar m = 0; m < lnc_pkg::NUM_MESH_PORTS; m++) begin : g_link
        localparam int NEIGHBOR_X = (m == 1) ? x + 1 : (m == 3) ? x - 1 : x;
        localparam int NEIGHBOR_Y = (m == 0) ? y - 1 : (m == 2) ? y + 1 : y;
        localparam int OUT_PORT = m + 1;
        localparam int IN_PORT = (m + 2) % lnc_pkg::NUM_MESH_PORTS + 1;

        if (NEIGHBOR_X >= 0 && NEIGHBOR_X < MESH_X && NEIGHBOR_Y >= 0 && NEIGHBOR_Y < MESH_Y)
        begin : g_neighbor
          logic [`LNC_CREDIT_NVC-1:0] granted;
          logic [`LNC_CREDIT_NVC-1:0] returned;
          logic [`LNC_CREDIT_NVC-1:0] grown;
          logic [`LNC_CREDIT_NVC-1:0] given;
          logic enable;

          // Reach into the two routers
          for (genvar v = 0; v < `LNC_CREDIT_NVC; v++) begin : g_vc
            assign granted[v] = `LNC_CREDIT_ROUTER(y, x).u_xbar.g_out[OUT_PORT].u_out.g_vc[v].granted;
            assign returned[v] = `LNC_CREDIT_ROUTER(y, x).u_xbar.g_out[OUT_PORT].u_out.g_vc[v].returned;
            assign grown[v] = `LNC_CREDIT_ROUTER(y, x).u_xbar.g_out[OUT_PORT].u_out.g_vc[v].grow;
            assign given[v] = `LNC_CREDIT_ROUTER(y, x).u_xbar.g_out[OUT_PORT].u_out.g_vc[v].give;
          end

          // Stop checking a link once either end declares it dead
          assign enable = !`LNC_CREDIT_ROUTER(y, x).link_dead[m]
              && !`LNC_CREDIT_ROUTER(NEIGHBOR_Y, NEIGHBOR_X).link_dead[(m+2)%4];

          lnc_credit_link_chk #(
              .NVC (`LNC_CREDIT_NVC),
              .LINK($sformatf("link (%0d,%0d) port %0d", x, y, OUT_PORT))
          ) u_credit_chk (
              .clk     (`LNC_CREDIT_CLK),
              .rst_n   (`LNC_CREDIT_RST_N),
              .enable  (enable),
              .granted (granted),
              .returned(returned),
              .grown   (grown),
              .given   (given),
              .counter (`LNC_CREDIT_ROUTER(y, x).u_xbar.g_out[OUT_PORT].u_out.counter),
              .written (`LNC_CREDIT_ROUTER(NEIGHBOR_Y, NEIGHBOR_X).g_input[IN_PORT].u_ibuf.write_valid),
              .occupied(`LNC_CREDIT_ROUTER(NEIGHBOR_Y, NEIGHBOR_X).g_input[IN_PORT].u_ibuf.count),
              .depth   (`LNC_CREDIT_ROUTER(NEIGHBOR_Y, NEIGHBOR_X).g_input[IN_PORT].u_ibuf.depth),
              .message (`LNC_CREDIT_ROUTER(NEIGHBOR_Y, NEIGHBOR_X).g_input[IN_PORT].u_ibuf.credit_msg),
              .yield_valid(`LNC_CREDIT_ROUTER(NEIGHBOR_Y, NEIGHBOR_X).g_input[IN_PORT].u_ibuf.yield_valid),
              .yield_vc(`LNC_CREDIT_ROUTER(NEIGHBOR_Y, NEIGHBOR_X).g_input[IN_PORT].u_ibuf.yield_vc)
          );
        end
      end
    end
  end
