// Reroute cache testbench

module tb_lnc_route_cache;
  import lnc_pkg::*;

  localparam int unsigned ENTRIES = 16;
  localparam int unsigned FEW_DESTINATIONS = 12;
  localparam int unsigned MANY_DESTINATIONS = 24;
  localparam int unsigned PHASE_CYCLES = 4000;
  localparam int unsigned WATCHDOG_CYCLES = 20000;

  typedef enum {
    ABSENT,
    MAYBE,
    PRESENT
  } presence_e;

  // One cycle of stimulus
  class cache_op;
    rand bit fill;
    rand bit flush;
    rand int unsigned fill_pick;
    rand logic [1:0] fill_index;
    rand bit fill_cut;
    rand int unsigned lookup_pick;
    int unsigned destinations;

    constraint c_kind {
      fill dist {
        1 := 45,
        0 := 55
      };
      flush dist {
        1 := 2,
        0 := 98
      };
      !(fill && flush);
      fill_cut dist {
        1 := 15,
        0 := 85
      };
    }
    constraint c_picks {
      fill_pick < destinations;
      lookup_pick < destinations + 4;
    }
  endclass

  // Expected contents, without the victim order
  // A destination is PRESENT when no fill since its own can have evicted it,
  // and MAYBE once one could have. Either way its last fill gives its values.
  class cache_model;
    presence_e presence[coord_t];
    logic [1:0] index[coord_t];
    bit cut[coord_t];

    function int unsigned held();
      held = 0;
      foreach (presence[d]) begin
        if (presence[d] != ABSENT) held++;
      end
    endfunction

    function void fill(coord_t dst, logic [1:0] new_index, bit new_cut);
      bit known = presence.exists(dst) && presence[dst] == PRESENT;
      bit counted = presence.exists(dst) && presence[dst] != ABSENT;

      // Mark every entry as possibly evicted when the fill can need a victim
      if (!known && held() + (counted ? 0 : 1) > ENTRIES) begin
        foreach (presence[d]) begin
          if (presence[d] == PRESENT) presence[d] = MAYBE;
        end
      end
      presence[dst] = PRESENT;
      index[dst] = new_index;
      cut[dst] = new_cut;
    endfunction

    function void flush();
      foreach (presence[d]) begin
        if (!cut[d]) presence[d] = ABSENT;
      end
    endfunction

    function presence_e state_of(coord_t dst);
      return presence.exists(dst) ? presence[dst] : ABSENT;
    endfunction
  endclass

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic flush;
  coord_t lookup_dst;
  logic lookup_hit;
  logic [1:0] lookup_index;
  logic lookup_cut;
  logic fill_valid;
  coord_t fill_dst;
  logic [1:0] fill_index;
  logic fill_cut;
  int cycle = 0;
  int errors = 0;

  always #5 clk = ~clk;

  // Stop a hung run
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog expired after %0d cycles", cycle);
    end
  end

  lnc_route_cache #(
      .ENTRIES(ENTRIES)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .lookup_dst  (lookup_dst),
      .lookup_hit  (lookup_hit),
      .lookup_index(lookup_index),
      .lookup_cut  (lookup_cut),
      .fill_valid  (fill_valid),
      .fill_dst    (fill_dst),
      .fill_index  (fill_index),
      .fill_cut    (fill_cut)
  );

  coord_t destination[MANY_DESTINATIONS + 4];
  cache_model model = new();
  int unsigned checks[presence_e];

  // Spread the destinations over the mesh
  function automatic void choose_destinations();
    for (int i = 0; i < MANY_DESTINATIONS + 4; i++) begin
      bit fresh;
      do begin
        destination[i] = coord_t'($urandom);
        fresh = 1'b1;
        for (int j = 0; j < i; j++) begin
          if (destination[j] == destination[i]) fresh = 1'b0;
        end
      end while (!fresh);
    end
  endfunction

  // Compare one lookup with the model
  task automatic check_lookup(coord_t dst);
    presence_e state = model.state_of(dst);
    bit matched = lookup_hit || lookup_cut;
    bit agrees = 1'b0;
    if (state != ABSENT) begin
      agrees = lookup_hit == !model.cut[dst] && lookup_cut == model.cut[dst]
          && lookup_index == model.index[dst];
    end
    checks[state]++;
    case (state)
      ABSENT: begin
        if (matched) begin
          errors++;
          $error("cycle %0d: (%0d,%0d) not cached, lookup gave hit %0b cut %0b", cycle, dst.x,
                 dst.y, lookup_hit, lookup_cut);
        end
      end
      PRESENT: begin
        if (!agrees) begin
          errors++;
          $error("cycle %0d: (%0d,%0d) gave hit %0b cut %0b index %0d, expected cut %0b index %0d",
                 cycle, dst.x, dst.y, lookup_hit, lookup_cut, lookup_index, model.cut[dst],
                 model.index[dst]);
        end
      end
      default: begin
        if (matched && !agrees) begin
          errors++;
          $error("cycle %0d: (%0d,%0d) gave cut %0b index %0d, last filled with cut %0b index %0d",
                 cycle, dst.x, dst.y, lookup_cut, lookup_index, model.cut[dst], model.index[dst]);
        end
      end
    endcase
  endtask

  // Drive one phase of random fills, flushes and lookups
  task automatic run_phase(string name, int unsigned destinations);
    cache_op op = new();
    op.destinations = destinations;
    for (int n = 0; n < PHASE_CYCLES; n++) begin
      @(negedge clk);
      if (!op.randomize()) begin
        $fatal(1, "randomize failed");
      end
      fill_valid = op.fill;
      fill_dst = destination[op.fill_pick];
      fill_index = op.fill_index;
      fill_cut = op.fill_cut;
      flush = op.flush;
      lookup_dst = destination[op.lookup_pick];
      #1;
      check_lookup(lookup_dst);

      // Apply the edge to the model
      @(posedge clk);
      if (flush) model.flush();
      else if (fill_valid) model.fill(fill_dst, fill_index, fill_cut);
      if (n % 1000 == 999) begin
        $display("%s: cycle %0d, %0d held, checks absent %0d maybe %0d present %0d, %0d errors",
                 name, cycle, model.held(), checks[ABSENT], checks[MAYBE], checks[PRESENT], errors);
      end
    end
  endtask

  initial begin
    flush = 1'b0;
    fill_valid = 1'b0;
    fill_dst = '0;
    fill_index = '0;
    fill_cut = 1'b0;
    lookup_dst = '0;
    checks[ABSENT] = 0;
    checks[MAYBE] = 0;
    checks[PRESENT] = 0;
    choose_destinations();
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Check refills and flushes without eviction, then with it
    run_phase("few", FEW_DESTINATIONS);
    run_phase("many", MANY_DESTINATIONS);

    if (checks[PRESENT] == 0 || checks[MAYBE] == 0 || checks[ABSENT] == 0) begin
      $fatal(1, "a lookup case was never reached");
    end
    if (errors != 0) begin
      $fatal(1, "%0d mismatches", errors);
    end
    $display("finished at cycle %0d", cycle);
    $display("PASS route_cache");
    $finish;
  end

endmodule
