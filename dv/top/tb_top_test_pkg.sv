// Top testbench environment and tests

package tb_top_test_pkg;
  import tb_top_pkg::*;
  import tb_top_agent_pkg::*;

  typedef virtual tb_top_mesh_if #(.MESH_X(MESH_X), .MESH_Y(MESH_Y)) mesh_vif_t;

  // Register map
  localparam bit [11:0] REG_ID = 12'h000;
  localparam bit [11:0] REG_TILE_INFO = 12'h004;
  localparam bit [11:0] REG_BUILD_INFO = 12'h008;
  localparam bit [11:0] REG_ROUTE_CFG = 12'h010;
  localparam bit [11:0] REG_BIST_CFG = 12'h014;
  localparam bit [11:0] REG_LINK_CFG = 12'h018;
  localparam bit [11:0] REG_ERROR_WINDOW = 12'h01C;
  localparam bit [11:0] REG_NI_TIMEOUT = 12'h020;
  localparam bit [11:0] REG_FAULT_MAP = 12'h040;
  localparam bit [11:0] REG_FAULT_SET = 12'h044;
  localparam bit [11:0] REG_SLOT_STATUS = 12'h080;
  localparam bit [11:0] REG_VC_DEPTH = 12'h0A0;
  localparam bit [11:0] REG_CNT_CRC_ERROR = 12'h100;
  localparam bit [11:0] REG_CNT_REPLAY = 12'h104;
  localparam bit [11:0] REG_CNT_LINK_DEATH = 12'h110;
  localparam bit [11:0] REG_CNT_DECERR = 12'h114;
  localparam bit [11:0] REG_CNT_SLVERR = 12'h118;
  localparam bit [11:0] REG_CNT_TIMEOUT = 12'h11C;
  localparam bit [11:0] REG_CNT_CLEAR = 12'h120;
  localparam bit [11:0] REG_CNT_THRESHOLD = 12'h124;
  localparam bit [11:0] REG_INT_STATUS = 12'h140;
  localparam bit [11:0] REG_INT_ENABLE = 12'h144;
  localparam bit [11:0] REG_CNT_NOTICE = 12'h16C;
  localparam bit [11:0] REG_CNT_DROPPED = 12'h170;
  localparam bit [11:0] REG_CNT_LATE = 12'h174;

  localparam bit [31:0] ROUTE_CFG_RESET = 32'h0040_2680;
  localparam int unsigned K_LSB = 12;

  localparam bit [31:0] SHORT_ROUTE_CFG = 32'h0010_2620;

  // Tile whose FAULT_SET the register test writes
  localparam int FAULT_TILE = 5 % NT;
  localparam string COUNTER_NAMES[8] = '{"CNT_CRC_ERROR", "CNT_REPLAY", "CNT_CORRECTED", "CNT_POISONED",
                                         "CNT_LINK_DEATH", "CNT_DECERR", "CNT_SLVERR", "CNT_TIMEOUT"};

  typedef enum {
    ACCESS_RO,
    ACCESS_RW,
    ACCESS_W1C
  } access_e;

  typedef struct {
    bit [11:0] addr;
    string     name;
    access_e   access;
    bit [31:0] writable;
  } reg_info_t;

  // Cases of a head whose XY port dies near its VC grant
  typedef enum {
    REROUTE_ANY,
    REROUTE_REFUSED,
    REROUTE_WON,
    REROUTE_LOST,
    REROUTE_LEFT
  } reroute_case_e;

  // Name the death a reroute round plans by
  // A string variable keeps both simulators from padding the shorter name.
  function automatic string death_name(bit by_link);
    string name = "death";
    if (by_link) name = "link death";
    return name;
  endfunction

  function automatic string reroute_case_name(reroute_case_e value);
    case (value)
      REROUTE_REFUSED: return "head refused before the grant";
      REROUTE_WON: return "head that won its VC and gave it back";
      REROUTE_LOST: return "head that won its VC and was lost with no flit past the link";
      REROUTE_LEFT: return "head whose flits had left";
      default: return "any case";
    endcase
  endfunction

  typedef class top_cfg_tests;

  // Shared test settings
  class top_config;
    static int unsigned transactions = 0;
    static int unsigned window = 12;
  endclass

  class top_env;
    string         name;
    tile_vif_t     vifs[NT];
    mesh_vif_t     mesh;
    axi_master     masters[NT];
    axi_slave      slaves[NT];
    apb_master     apbs[NT];
    top_model      model;
    top_scoreboard scoreboard;
    bit            tile_reset_request[NT];
    bit            mesh_reset_request = 1;
    longint        cycle_limit = 200000;
    longint        stall_limit = 40000;
    longint        report_every = 10000;
    int            generators_running;
    bit            pick_through_faults = 1;
    int unsigned   probe_ttl = 128;
    int unsigned   backoff_limit = 64;

    function new(string name, tile_vif_t vifs[NT], mesh_vif_t mesh);
      this.name = name;
      this.vifs = vifs;
      this.mesh = mesh;
      model = new();
      model.reset_fifo_counts();
      scoreboard = new(model);
      for (int t = 0; t < NT; t++) begin
        masters[t] = new(t, vifs[t], scoreboard);
        slaves[t] = new(t, vifs[t], scoreboard);
        apbs[t] = new(t, vifs[t]);
        tile_reset_request[t] = 1;
        vifs[t].rst_n = 0;
        vifs[t].psel = 0;
        vifs[t].penable = 0;
        vifs[t].s_awvalid = 0;
        vifs[t].s_wvalid = 0;
        vifs[t].s_arvalid = 0;
        vifs[t].s_bready = 0;
        vifs[t].s_rready = 0;
        vifs[t].m_awready = 0;
        vifs[t].m_wready = 0;
        vifs[t].m_arready = 0;
        vifs[t].m_bvalid = 0;
        vifs[t].m_rvalid = 0;
      end
      mesh.rst_n = 0;
      apply_fuses();
    endfunction

    function void fail(string text);
      scoreboard.fail(text);
    endfunction

    function void note(string text);
      $display("[%0d] %s: %s", tb_clock::mesh_cycle, name, text);
    endfunction

    // Fuses follow the model's fault map
    function void apply_fuses();
      foreach (model.tile_dead[t]) mesh.fuse_tile_dead[t] = model.tile_dead[t];
      foreach (model.link_dead_h[i]) mesh.fuse_link_dead_h[i] = model.link_dead_h[i];
      foreach (model.link_dead_v[i]) mesh.fuse_link_dead_v[i] = model.link_dead_v[i];
      model.refresh();
    endfunction

    // Bounds of the specification at the current ROUTE_CFG
    function longint decerr_bound();
      return 8 * (MESH_X + MESH_Y - 2) + 28 * probe_ttl + 2 * backoff_limit + 16;
    endfunction

    function longint drain_bound();
      return 4 * (MESH_X + MESH_Y - 2) + probe_ttl * (backoff_limit + 12) + LONGEST_PACKET;
    endfunction

    // Cut both directions of a link on its wires; the link then dies by its heartbeat
    function void cut_link(int tile, int direction);
      int there = model.neighbor_of(tile, direction);
      if (there < 0) return;
      link_force::cut[tile][direction] = 1;
      link_force::cut[there][(direction+2)%4] = 1;
      model.set_link(tile, direction, 1, 1);
    endfunction

    // Kill links in operation and widen the expectations of what they can cut
    // Requests accepted within a settling time after the cut can still enter
    // the link before either end declares it dead, so they may be cut too.
    function void kill_links(int tiles[$], int directions[$], string what);
      foreach (tiles[i]) cut_link(tiles[i], directions[i]);
      scoreboard.mark_cut_outstanding();
      foreach (masters[t]) begin
        foreach (masters[t].aw_queue[i]) scoreboard.mark_cut(masters[t].aw_queue[i]);
        foreach (masters[t].ar_queue[i]) scoreboard.mark_cut(masters[t].ar_queue[i]);
        if (masters[t].aw_current != null) scoreboard.mark_cut(masters[t].aw_current);
        if (masters[t].ar_current != null) scoreboard.mark_cut(masters[t].ar_current);
      end
      scoreboard.cut_until = tb_clock::mesh_cycle + 1000;
      note($sformatf("%s killed, %0d transactions may be cut, faults now:%s", what, scoreboard.cut_marked,
                     model.describe_faults()));
    endfunction

    function void kill_link(int tile, int direction, string what);
      int tiles[$];
      int directions[$];
      tiles.push_back(tile);
      directions.push_back(direction);
      kill_links(tiles, directions, what);
    endfunction

    // Draw dead links for the fuses until the mesh stays connected with short detours
    function bit draw_dead_links(int count, int max_detour);
      repeat (100) begin
        int drawn = 0;
        model.clear_faults();
        while (drawn < count) begin
          int tile = $urandom_range(0, NT - 1);
          int direction = chance(50) ? 1 : 2;
          if (model.neighbor_of(tile, direction) < 0 || !model.link_live(tile, direction)) continue;
          model.set_link(tile, direction, 1, 0);
          drawn++;
        end
        if (model.mesh_connected() && model.worst_detour() <= max_detour) return 1;
      end
      fail($sformatf("no pattern of %0d dead links keeps the mesh connected within %0d detours", count, max_detour));
      return 0;
    endfunction

    // Live tiles other than one excluded tile are still connected
    function bit others_connected(int excluded);
      int anchor = -1;
      for (int t = 0; t < NT; t++) begin
        if (t == excluded || model.tile_dead[t]) continue;
        if (anchor < 0) anchor = t;
        else if (!model.connected(anchor, t)) return 0;
      end
      return 1;
    endfunction

    // Per-tile sampling and driving
    task automatic tile_loop(int t);
      forever begin
        @(posedge vifs[t].clk);
        masters[t].sample();
        slaves[t].sample();
        @(negedge vifs[t].clk);
        vifs[t].rst_n = !tile_reset_request[t];
        masters[t].drive();
        slaves[t].drive();
      end
    endtask

    task automatic mesh_loop();
      forever begin
        @(negedge mesh.clk);
        mesh.rst_n = !mesh_reset_request;
      end
    endtask

    // Fail a run that stops making progress or runs too long
    task automatic watchdog();
      longint next_report = report_every;
      forever begin
        @(posedge mesh.clk);
        if (tb_clock::mesh_cycle > cycle_limit) begin
          dump_outstanding();
          $fatal(1, "[%0d] %s: watchdog, cycle limit %0d reached", tb_clock::mesh_cycle, name, cycle_limit);
        end
        if (scoreboard.outstanding() > 0 && tb_clock::mesh_cycle - scoreboard.last_progress > stall_limit) begin
          dump_outstanding();
          $fatal(1, "[%0d] %s: watchdog, no response for %0d mesh cycles with %0d transactions outstanding",
                 tb_clock::mesh_cycle, name, stall_limit, scoreboard.outstanding());
        end
        if (tb_clock::mesh_cycle >= next_report) begin
          note(scoreboard.summary());
          next_report += report_every;
        end
      end
    endtask

    function void dump_outstanding();
      int shown = 0;
      foreach (scoreboard.by_key[key]) begin
        axi_txn txn = scoreboard.by_key[key];
        if (txn.done || txn.abandoned) continue;
        if (shown++ < 12) begin
          $display("  outstanding: %s, accepted at %0d, landed %0d", txn.describe(), txn.accept_cycle,
                   txn.land_count);
        end
      end
    endfunction

    task automatic start();
      fork
        mesh_loop();
        watchdog();
      join_none
      for (int t = 0; t < NT; t++) begin
        fork
          automatic int tile = t;
          tile_loop(tile);
        join_none
      end
    endtask

    task automatic wait_mesh(int cycles);
      repeat (cycles) @(posedge mesh.clk);
    endtask

    task automatic wait_tile(int t, int cycles);
      repeat (cycles) @(posedge vifs[t].clk);
    endtask

    // Both domains in reset, then out together
    task automatic reset_all(int cycles = 20);
      mesh_reset_request = 1;
      foreach (tile_reset_request[t]) tile_reset_request[t] = 1;
      wait_mesh(cycles);
      mesh_reset_request = 0;
      foreach (tile_reset_request[t]) tile_reset_request[t] = 0;
      wait_mesh(20);
      note("out of reset");
    endtask

    // Mesh reset alone
    task automatic mesh_reset(int cycles = 20);
      note("mesh reset asserted");
      scoreboard.mark_reset_hit(-1, -1);
      scoreboard.mesh_reset_window = 1;
      mesh_reset_request = 1;
      @(posedge mesh.clk);
      while (mesh.rst_n) @(posedge mesh.clk);
      wait_mesh(cycles);
      scoreboard.mark_reset_hit(-1, -1);
      mesh_reset_request = 0;
      @(posedge mesh.clk);
      while (!mesh.rst_n) @(posedge mesh.clk);
      scoreboard.mesh_reset_window = 0;
      note("mesh reset released");
    endtask

    // Tile reset alone; queued requests are presented in the first legal cycle
    task automatic tile_reset(int t, int cycles = 16, axi_txn first[$] = {});
      note($sformatf("tile %0d reset asserted", t));
      scoreboard.mark_reset_hit(-1, t);
      scoreboard.target_reset_window[t] = 1;
      tile_reset_request[t] = 1;
      @(posedge vifs[t].clk);
      while (vifs[t].rst_n) @(posedge vifs[t].clk);
      wait_tile(t, cycles);
      foreach (first[i]) masters[t].send(first[i]);
      tile_reset_request[t] = 0;
      @(posedge vifs[t].clk);
      while (!vifs[t].rst_n) @(posedge vifs[t].clk);
      note($sformatf("tile %0d reset released", t));
      fork
        begin
          wait_mesh(40);
          scoreboard.mark_reset_hit(-1, t);
          if (!tile_reset_request[t]) scoreboard.target_reset_window[t] = 0;
        end
      join_none
    endtask

    // Take off forced deaths and start the mesh again with every link of the fuses alive
    // The mesh reset returns the registers to their reset values, so the given
    // ROUTE_CFG and NI_TIMEOUT are written again in every tile.
    task automatic fresh_mesh(bit [31:0] route_cfg = ROUTE_CFG_RESET, int unsigned timeout = 32'h1000);
      router_watch::disarm_all();
      foreach (link_force::cut[t, p]) link_force::cut[t][p] = 0;
      wait_mesh(4);
      mesh_reset(20);
      model.clear_kills();
      scoreboard.cut_until = -1;
      wait_mesh(50);
      if (route_cfg != ROUTE_CFG_RESET) write_all(REG_ROUTE_CFG, route_cfg, "ROUTE_CFG");
      if (timeout != 32'h1000) set_ni_timeout(timeout);
      router_watch::clear();
      head_probe::clear();
    endtask

    // Wait until nothing is queued, outstanding or owed by a target
    task automatic wait_quiet(string what = "traffic");
      bit quiet = 0;
      while (!quiet) begin
        wait_mesh(16);
        quiet = scoreboard.outstanding() == 0 && generators_running == 0;
        foreach (masters[t]) if (masters[t].waiting() != 0) quiet = 0;
        foreach (slaves[t]) if (slaves[t].busy() - slaves[t].held.size() != 0) quiet = 0;
      end
      note($sformatf("%s done: %s", what, scoreboard.summary()));
    endtask

    // Register accesses
    task automatic reg_access(int t, bit write, bit [11:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
                              output bit slverr);
      bit aborted;
      apbs[t].access(write, addr, wdata, rdata, slverr, aborted);
      if (aborted) fail($sformatf("tile %0d APB %s of %h was aborted", t, write ? "write" : "read", addr));
    endtask

    task automatic reg_write(int t, bit [11:0] addr, bit [31:0] data, bit expect_error = 0);
      bit [31:0] rdata;
      bit slverr;
      reg_access(t, 1, addr, data, rdata, slverr);
      if (slverr != expect_error) begin
        fail($sformatf("tile %0d APB write of %h to %h: PSLVERR %0d, expected %0d", t, data, addr, slverr,
                       expect_error));
      end
    endtask

    task automatic reg_check(int t, bit [11:0] addr, bit [31:0] expected, string what, bit expect_error = 0);
      bit [31:0] rdata;
      bit slverr;
      reg_access(t, 0, addr, 0, rdata, slverr);
      if (slverr != expect_error) begin
        fail($sformatf("tile %0d APB read of %s (%h): PSLVERR %0d, expected %0d", t, what, addr, slverr,
                       expect_error));
      end else if (rdata !== expected) begin
        fail($sformatf("tile %0d %s (%h) reads %h, expected %h", t, what, addr, rdata, expected));
      end
    endtask

    // Same NI_TIMEOUT in every tile, as the target discard needs
    task automatic set_ni_timeout(int unsigned cycles);
      fork
        begin
          for (int t = 0; t < NT; t++) begin
            fork
              automatic int tile = t;
              begin
                reg_write(tile, REG_NI_TIMEOUT, cycles);
                reg_check(tile, REG_NI_TIMEOUT, cycles, "NI_TIMEOUT");
              end
            join_none
          end
          wait fork;
        end
      join
      scoreboard.ni_timeout = cycles;
      note($sformatf("NI_TIMEOUT set to %0d in every tile", cycles));
    endtask

    // PROBE_TTL 32 and BACKOFF_LIMIT 16 in every tile cut the drain period
    // from 9,826 to 1,007 mesh cycles, so the holds after timeouts and resets
    // end within a short run. The DECERR bound falls to 512 cycles.
    task automatic short_drain();
      fork
        begin
          for (int t = 0; t < NT; t++) begin
            fork
              automatic int tile = t;
              begin
                reg_write(tile, REG_ROUTE_CFG, SHORT_ROUTE_CFG);
                reg_check(tile, REG_ROUTE_CFG, SHORT_ROUTE_CFG, "ROUTE_CFG");
              end
            join_none
          end
          wait fork;
        end
      join
      note("PROBE_TTL 32 and BACKOFF_LIMIT 16 in every tile, drain period 1007 mesh cycles");
    endtask

    // Transaction makers
    function int pick_id();
      if (chance(60)) return $urandom_range(0, 3);
      return $urandom_range(0, 255);
    endfunction

    function axi_txn shaped(int source, bit write);
      axi_txn txn = new();
      if (txn.randomize() with {write == local::write;} == 0) fail("transaction randomization failed");
      txn.source = source;
      txn.id = 8'(pick_id());
      return txn;
    endfunction

    function addr_t page_addr(int source, int target, area_e area, int page);
      return make_addr(tile_field(target), area, source, page, 0);
    endfunction

    // A free page of one area, or -1
    function int free_page(int source, int target, area_e area, bit write, bit prefer_written);
      int start = $urandom_range(0, PAGES_PER_AREA - 1);
      for (int pass = prefer_written ? 0 : 1; pass < 2; pass++) begin
        for (int i = 0; i < PAGES_PER_AREA; i++) begin
          int page = (start + i) % PAGES_PER_AREA;
          addr_t base = page_addr(source, target, area, page);
          if (pass == 0 && !model.written_page.exists(base)) continue;
          if (write ? model.page_free_for_write(base) : model.page_free_for_read(base)) return page;
        end
      end
      return -1;
    endfunction

    function axi_txn make(int source, int target, area_e area, bit write, int page = -1);
      axi_txn txn = shaped(source, write);
      if (page < 0) page = free_page(source, target, area, write, !write && area == AREA_DATA);
      if (page < 0) page = 0;
      txn.addr = make_addr(tile_field(target), area, source, page, txn.pick_offset(1));
      if (write) txn.fill_data();
      return txn;
    endfunction

    // Out-of-mesh address
    function axi_txn make_outside(int source, bit write);
      axi_txn txn = shaped(source, write);
      bit [3:0] x = 4'($urandom_range(0, 15));
      bit [3:0] y = 4'($urandom_range(0, 15));
      if (!OUTSIDE_EXISTS) $fatal(1, "no tile field lies outside a %0d x %0d mesh", MESH_X, MESH_Y);
      if (MESH_Y < 16 && (MESH_X == 16 || chance(50))) y = 4'($urandom_range(MESH_Y, 15));
      else x = 4'($urandom_range(MESH_X, 15));
      txn.addr = make_addr({y, x}, AREA_DATA, source, $urandom_range(0, PAGES_PER_AREA - 1), txn.pick_offset(1));
      if (write) txn.fill_data();
      return txn;
    endfunction

    function axi_txn fixed_shape(axi_txn txn, bit [7:0] len, bit [2:0] size, bit [1:0] burst);
      txn.len = len;
      txn.size = size;
      txn.burst = burst;
      return txn;
    endfunction

    function void send(axi_txn txn);
      masters[txn.source].send(txn);
    endfunction

    // Any connected tile, also behind a fault, unless XY paths are asked for
    function int random_target(int source);
      int target;
      repeat (64) begin
        target = $urandom_range(0, NT - 1);
        if (pick_through_faults ? model.connected(source, target) : model.round_trip(source, target)) return target;
      end
      return -1;
    endfunction

    // Short transaction without randomize(), which is slow in the simulator
    function axi_txn make_quick(int source, int target, area_e area, bit write, int max_beats);
      axi_txn txn = new();
      int page;
      txn.write = write;
      txn.source = source;
      txn.id = 8'(pick_id());
      txn.burst = chance(80) ? BURST_INCR : BURST_WRAP;
      txn.size = chance(70) ? 3'd3 : 3'($urandom_range(0, 2));
      txn.len = txn.burst == BURST_WRAP ? (chance(50) ? 8'd1 : 8'd3) : 8'($urandom_range(0, max_beats - 1));
      txn.qos = 4'($urandom_range(0, 15));
      txn.cache = 4'($urandom_range(0, 15));
      txn.prot = 3'($urandom_range(0, 7));
      txn.lock = 1'b0;
      page = free_page(source, target, area, write, !write && area == AREA_DATA);
      if (page < 0) page = 0;
      txn.addr = make_addr(tile_field(target), area, source, page, txn.pick_offset(1));
      if (write) txn.fill_data();
      return txn;
    endfunction

    // Open-loop traffic of one initiator at a set rate, with a stream of its own
    // The stream is seeded per tile, so a second run with the same seed offers
    // the same transactions at the same times.
    task automatic paced_traffic(int source, int count, real per_mesh_cycle, int seed, int hot, int hot_percent);
      real per_tile_cycle = per_mesh_cycle * 2500.0 / 1876.0;
      int unsigned threshold = int'(per_tile_cycle * 1000000.0);
      process::self().srandom(seed);
      generators_running++;
      for (int i = 0; i < count; i++) begin
        int target;
        bit write;
        while ($urandom_range(0, 999999) >= threshold) @(posedge vifs[source].clk);
        while (scoreboard.in_flight[source] >= 48) @(posedge vifs[source].clk);
        target = hot >= 0 && chance(hot_percent) && model.connected(source, hot) ? hot : random_target(source);
        write = chance(50);
        if (target < 0) target = source;
        send(make_quick(source, target, write || chance(50) ? AREA_DATA : AREA_PATTERN, write, 8));
        @(posedge vifs[source].clk);
      end
      generators_running--;
    endtask

    // One random request of the all-to-all mix
    function axi_txn random_request(int source, bit with_errors);
      int target = random_target(source);
      int unsigned choice = $urandom_range(0, 99);
      if (model.tile_dead[source]) return make(source, $urandom_range(0, NT - 1), AREA_DATA, chance(50));
      if (target < 0 && !OUTSIDE_EXISTS && model.round_trip(source, source)) return make(source, source, AREA_DATA, chance(50));
      if (target < 0) return make_outside(source, chance(50));
      if (with_errors && choice < 3) return make(source, target, chance(50) ? AREA_SLVERR : AREA_DECERR, chance(50));
      if (with_errors && choice < 5 && OUTSIDE_EXISTS) return make_outside(source, chance(50));
      if (choice < 45) return make(source, target, AREA_DATA, 1);
      if (choice < 75) return make(source, target, AREA_DATA, 0);
      return make(source, target, AREA_PATTERN, 0);
    endfunction

    // Traffic shape of every port
    function void randomize_ports();
      foreach (masters[t]) begin
        masters[t].aw_gap_percent = $urandom_range(0, 50);
        masters[t].w_gap_percent = $urandom_range(0, 40);
        masters[t].ar_gap_percent = $urandom_range(0, 50);
        masters[t].bready_percent = $urandom_range(20, 100);
        masters[t].rready_percent = $urandom_range(20, 100);
        masters[t].w_may_lead = chance(50);
        slaves[t].awready_percent = $urandom_range(30, 100);
        slaves[t].wready_percent = $urandom_range(30, 100);
        slaves[t].arready_percent = $urandom_range(30, 100);
        slaves[t].latency_min = $urandom_range(0, 4);
        slaves[t].latency_max = slaves[t].latency_min + $urandom_range(0, 40);
        slaves[t].interleave = chance(60);
      end
    endfunction

    function void full_speed_ports();
      foreach (masters[t]) begin
        masters[t].aw_gap_percent = 0;
        masters[t].w_gap_percent = 0;
        masters[t].ar_gap_percent = 0;
        masters[t].bready_percent = 100;
        masters[t].rready_percent = 100;
        slaves[t].awready_percent = 100;
        slaves[t].wready_percent = 100;
        slaves[t].arready_percent = 100;
        slaves[t].latency_min = 0;
        slaves[t].latency_max = 0;
        slaves[t].interleave = 0;
      end
    endfunction

    // Random traffic from one initiator with a bounded number in flight
    task automatic traffic(int source, int count, bit with_errors, int window);
      generators_running++;
      for (int i = 0; i < count; i++) begin
        while (scoreboard.in_flight[source] >= window) @(posedge vifs[source].clk);
        if ($urandom_range(0, 3) == 0) wait_tile(source, $urandom_range(1, 20));
        send(random_request(source, with_errors));
      end
      generators_running--;
    endtask

    task automatic generate_all(int count, bit with_errors, int window = top_config::window);
      for (int t = 0; t < NT; t++) begin
        fork
          automatic int source = t;
          traffic(source, count, with_errors, window);
        join_none
      end
    endtask

    task automatic wait_generators();
      while (generators_running != 0) wait_mesh(16);
    endtask

    function void finish();
      scoreboard.final_check();
      note(scoreboard.summary());
    endfunction

    // Write one register in every tile and read it back
    task automatic write_all(bit [11:0] addr, bit [31:0] value, string what);
      fork
        begin
          for (int t = 0; t < NT; t++) begin
            fork
              automatic int tile = t;
              begin
                reg_write(tile, addr, value);
                reg_check(tile, addr, value, what);
              end
            join_none
          end
          wait fork;
        end
      join
    endtask

    // Read every event counter of every tile
    task automatic read_counters(ref bit [31:0] counts[NT][8]);
      bit [31:0] values[NT][8];
      fork
        begin
          for (int t = 0; t < NT; t++) begin
            fork
              automatic int tile = t;
              begin
                for (int i = 0; i < 8; i++) begin
                  bit [31:0] rdata;
                  bit slverr;
                  reg_access(tile, 0, 12'(32'(REG_CNT_CRC_ERROR) + 4 * i), 0, rdata, slverr);
                  if (slverr) fail($sformatf("tile %0d read of %s got PSLVERR", tile, COUNTER_NAMES[i]));
                  values[tile][i] = rdata;
                end
              end
            join_none
          end
          wait fork;
        end
      join
      counts = values;
    endtask

    // Print the counters that the register map has, summed over the tiles
    function void print_counters(bit [31:0] counts[NT][8]);
      string line = "";
      for (int i = 0; i < 8; i++) begin
        longint total = 0;
        for (int t = 0; t < NT; t++) total += counts[t][i];
        line = {line, $sformatf(" %s %0d", COUNTER_NAMES[i], total)};
      end
      note($sformatf("counters over all tiles:%s", line));
    endfunction

    function longint counter_total(bit [31:0] counts[NT][8], int index);
      longint total = 0;
      for (int t = 0; t < NT; t++) total += counts[t][index];
      return total;
    endfunction

    // Circuit traffic seen on the link wires
    // The register map has no probe counter, so the refusals that a router
    // settles inside itself are not visible. What crosses the links is.
    function void print_probe_traffic(string what);
      real refused = link_watch::probes == 0 ? 0.0 :
          real'(link_watch::nack_busy) / real'(link_watch::probes);
      note($sformatf("%s: %0d probe hops, NACK %0d busy and %0d other, KILL %0d (%0d cut), COMPLETE %0d, ABORT %0d",
                     what, link_watch::probes, link_watch::nack_busy, link_watch::nack_other, link_watch::kills,
                     link_watch::kills_cut, link_watch::completes, link_watch::aborts));
      note($sformatf("%s: busy NACKs per probe hop %0.3f (the register map has no probe refusal counter)", what,
                     refused));
    endfunction

    // Wait until one transaction has completed, within a limit
    task automatic wait_done(axi_txn txn, longint limit, string what);
      longint start = tb_clock::mesh_cycle;
      while (!txn.done && tb_clock::mesh_cycle - start < limit) wait_mesh(1);
      if (!txn.done) fail($sformatf("%s: %s got no response within %0d mesh cycles", what, txn.describe(), limit));
    endtask

    // No flit may move once the drain bound has passed after the last injection
    task automatic check_drain(string what);
      longint last = head_probe::last_flit[0];
      longint bound = drain_bound();
      longint moved;
      while (tb_clock::mesh_cycle < last + bound + 100) wait_mesh(50);
      moved = link_watch::last_flit > head_probe::last_flit[1] ? link_watch::last_flit : head_probe::last_flit[1];
      if (moved > last + bound) begin
        fail($sformatf("%s: a flit moved at cycle %0d, %0d cycles after the last injection, drain bound %0d", what,
                       moved, moved - last, bound));
      end
      note($sformatf("%s: last flit moved %0d cycles after the last injection, drain bound %0d", what, moved - last,
                     bound));
    endtask
  endclass

  typedef class top_reset_tests;
  typedef class top_count_tests;

  // Every test of the top
  class top_tests;
    top_env env;
    string  name;
    longint decerr_worst = 0;
    int     decerr_measured = 0;
    top_reset_tests reset_tests;
    top_count_tests count_tests;

    function new(top_env env);
      this.env = env;
      this.name = env.name;
    endfunction

    // Build the reset and counter tests only when one runs, because a new object takes a
    // value from the thread's random generator
    function top_reset_tests resets();
      if (reset_tests == null) reset_tests = new(env);
      return reset_tests;
    endfunction

    function top_count_tests counts();
      if (count_tests == null) count_tests = new(env);
      return count_tests;
    endfunction

    function int count(int default_count);
      return top_config::transactions != 0 ? top_config::transactions : default_count;
    endfunction

    task automatic run();
      string test = name;
      top_cfg_tests cfg = new(env);

      // Every transaction ends by NI_TIMEOUT, so a long silence in the fault tests is a hang
      // After a timeout the NI holds new requests to that tile for up to two drain bounds and the
      // errored tag for up to three, so the limit covers three drain bounds past NI_TIMEOUT.
      if (name.substr(0, 2) == "uc1" || name.substr(0, 2) == "uc3" ||
          name inside {"stale_neighbor", "decerr_afar"}) begin
        env.stall_limit = 3 * env.drain_bound() + 32'h1000 + 64;
        if (env.stall_limit < 8000) env.stall_limit = 8000;
        env.report_every = 1000;
      end

      // Report often on the large meshes, which simulate slowly
      if (NT > 16) env.report_every = 1000;

      // Drop the suffix that names the build's size, as in uc1_kill_8x8; another size stays in the name
      // and fails as an unknown test
      begin
        string size = $sformatf("_%0dx%0d", MESH_X, MESH_Y);
        if (test.len() > size.len() && test.substr(test.len() - size.len(), test.len() - 1) == size) begin
          test = test.substr(0, test.len() - size.len() - 1);
        end
      end
      env.start();
      case (test)
        "smoke": smoke();
        "random": random_traffic(count(40), 1);
        "random_init": random_traffic(count(30), 0);
        "same_id_reads": same_id_reads();
        "fifo_order": fifo_order();
        "same_awid_writes": same_awid_writes();
        "channel_rates", "channel_rates_depth8", "channel_rates_depth16": channel_rates();
        "decerr": decerr();
        "slave_errors": slave_errors();
        "timeout": timeout();
        "ni_latency": ni_latency();
        "mesh_reset": mesh_reset_traffic();
        "tile_reset": tile_reset_traffic();
        "apb_mesh_reset": apb_mesh_reset();
        "regs": regs();
        "tile_reset_long_write": tile_reset_long_write();
        "reset_order": reset_order();
        "fused_tile": fused_tile();
        "error_counters": error_counters();
        "uc1_fuses", "uc1_fuses_trace": uc1_fuses(0);
        "uc1_fuses_hotspot": uc1_fuses(1);
        "uc1_kill": uc1_kill();
        "uc3_crc", "uc3_crc_long": uc3_crc();
        "uc3_cut": uc3_cut();
        "reroute_at": reroute(0);
        "reroute_after": reroute(1, REROUTE_WON);
        "reroute_before": reroute(-1, REROUTE_REFUSED);
        "reroute_won": reroute(0, REROUTE_WON, 1);
        "reroute_won_late": reroute(1, REROUTE_WON, 1);
        "notice_dead_port": notice_dead_port();
        "k_change", "k_change_long": k_change(0, 0);
        "k_change_one": k_change(1, 0);
        "k_change_detours": k_change(0, 1);
        "k_change_one_detours": k_change(1, 1);
        "stale_response": stale_response();
        "timeout_write_order": timeout_write_order();
        "k_change_detours_short": k_change(0, 1, 1);
        "uc1_unreachable": uc1_unreachable();
        "tag_losses", "tag_losses_short": tag_losses();
        "link_cfg_lower": cfg.link_cfg_lower();
        "link_cfg_random": cfg.link_cfg_random();
        "route_cfg_churn": cfg.route_cfg_churn();
        "tile_reset_inject": resets().tile_reset_inject();
        "tile_reset_idle": resets().tile_reset_idle();
        "mesh_reset_w_pending": resets().mesh_reset_w_pending();
        "mesh_reset_held": resets().mesh_reset_held();
        "mesh_reset_queued": resets().mesh_reset_queued();
        "mesh_resets_before_w": resets().mesh_resets_before_w();
        "error_count_burst": counts().error_count_burst(count(8000));
        default: other_test(test);
      endcase
      env.finish();
    endtask

    // Tests of a derived class
    virtual task automatic other_test(string test);
      $fatal(1, "unknown test %s on the %0d x %0d build", name, MESH_X, MESH_Y);
    endtask

    // One write and its read-back from every tile
    task automatic smoke();
      axi_txn writes[NT];
      env.reset_all();
      env.reg_check(0, REG_ID, 32'h4C4E_0001, "ID");
      for (int t = 0; t < NT; t++) begin
        writes[t] = env.make(t, (t + 5) % NT, AREA_DATA, 1, 0);
        void'(env.fixed_shape(writes[t], 3, 3, BURST_INCR));
        writes[t].addr[11:0] = 12'h100;
        writes[t].fill_data();
        env.send(writes[t]);
      end
      env.wait_quiet("writes");
      for (int t = 0; t < NT; t++) begin
        axi_txn read = env.make(t, (t + 5) % NT, AREA_DATA, 0, 0);
        void'(env.fixed_shape(read, 3, 3, BURST_INCR));
        read.addr = writes[t].addr;
        read.id = writes[t].id;
        env.send(read);
        env.send(env.make(t, (t + 3) % NT, AREA_PATTERN, 0));
      end
      env.wait_quiet("reads");
    endtask

    // All-to-all traffic with backpressure everywhere
    task automatic random_traffic(int per_tile, bit with_errors);
      env.reset_all();
      env.randomize_ports();
      env.note($sformatf("%0d transactions per tile, window %0d", per_tile, top_config::window));
      env.generate_all(per_tile, with_errors);
      env.wait_generators();
      env.wait_quiet();
    endtask

    // Reads with one ARID to a slow far tile and fast near tiles
    task automatic same_id_reads();
      int overlapped = 0;
      int rounds = 6;
      env.reset_all();
      env.randomize_ports();
      for (int round = 0; round < rounds; round++) begin
        int source = $urandom_range(0, NT - 1);
        int far = tile_of(MESH_X - 1 - tile_x(source), MESH_Y - 1 - tile_y(source));
        bit [7:0] id = 8'($urandom_range(0, 255));
        axi_txn reads[$];
        if (far == source) far = (source + 1) % NT;
        env.slaves[far].latency_min = 150;
        env.slaves[far].latency_max = 250;
        for (int i = 0; i < 8; i++) begin
          int target = (i % 2 == 0) ? far : $urandom_range(0, NT - 1);
          axi_txn read;
          if (target != far) begin
            env.slaves[target].latency_min = 0;
            env.slaves[target].latency_max = 2;
          end
          read = env.make(source, target, AREA_PATTERN, 0);
          read.id = id;
          reads.push_back(read);
          env.send(read);
        end
        env.wait_quiet($sformatf("round %0d from tile %0d, ARID %0d", round, source, id));
        foreach (reads[i]) begin
          for (int j = 0; j < i; j++) begin
            if (reads[i].land_cycle < reads[j].response_cycle && reads[i].target != reads[j].target) begin
              overlapped++;
              break;
            end
          end
        end
        env.randomize_ports();
      end
      env.note($sformatf("%0d reads reached their target while an earlier read with the same ARID was open",
                         overlapped));
      if (overlapped == 0) env.fail("reads with one ARID to different tiles never overlapped");
    endtask

    // Same ARID to one FIFO register returns 1, 2, 3 in issue order
    task automatic fifo_order();
      env.reset_all();
      env.randomize_ports();
      for (int round = 0; round < 8; round++) begin
        int source = $urandom_range(0, NT - 1);
        int target = $urandom_range(0, NT - 1);
        bit [7:0] id = 8'($urandom_range(0, 255));
        int reads = $urandom_range(2, 8);
        env.slaves[target].latency_min = 0;
        env.slaves[target].latency_max = 80;
        env.slaves[target].interleave = 1;
        for (int i = 0; i < reads; i++) begin
          axi_txn read = env.make(source, target, AREA_FIFO, 0, 0);
          void'(env.fixed_shape(read, i % 3 == 2 ? 8'($urandom_range(1, 3)) : 8'd0, 3,
                                i % 3 == 2 ? BURST_FIXED : BURST_INCR));
          read.addr[23:0] = '0;
          read.id = id;
          env.send(read);
        end
        env.wait_quiet($sformatf("round %0d: %0d FIFO reads from tile %0d to tile %0d, ARID %0d", round, reads,
                                 source, target, id));
      end
    endtask

    // Writes streamed on one AWID, with the measured rate
    task automatic same_awid_writes();
      env.reset_all();
      env.full_speed_ports();
      measure_writes(5, 6, 1, "adjacent tile");
      measure_writes(0, 15, 1, "far corner");
      measure_writes(5, 6, 0, "adjacent tile, distinct AWIDs");
      env.randomize_ports();
      for (int round = 0; round < 4; round++) begin
        int source = $urandom_range(0, NT - 1);
        bit [7:0] id = 8'($urandom_range(0, 255));
        for (int i = 0; i < 10; i++) begin
          axi_txn write = env.make(source, $urandom_range(0, NT - 1), AREA_DATA, 1);
          write.id = id;
          env.send(write);
        end
        env.wait_quiet($sformatf("round %0d of AWID %0d writes from tile %0d", round, id, source));
      end
    endtask

    task automatic measure_writes(int source, int target, bit same_id, string what);
      int bursts = 16;
      int beats = 16;
      longint start_tile;
      longint start_mesh;
      longint tile_cycles;
      longint mesh_cycles;
      real rate;
      env.masters[source].first_aw_tile_cycle = -1;
      for (int i = 0; i < bursts; i++) begin
        axi_txn write = env.make(source, target, AREA_DATA, 1);
        void'(env.fixed_shape(write, 8'(beats - 1), 3, BURST_INCR));
        write.addr[11:0] = '0;
        write.id = same_id ? 8'd7 : 8'(i);
        write.fill_data();
        foreach (write.wstrb[k]) write.wstrb[k] = 8'hFF;
        env.send(write);
      end
      start_mesh = tb_clock::mesh_cycle;
      env.wait_quiet(what);
      start_tile = env.masters[source].first_aw_tile_cycle;
      tile_cycles = env.masters[source].last_b_cycle - start_tile + 1;
      mesh_cycles = tb_clock::mesh_cycle - start_mesh;
      rate = real'(bursts * beats) / real'(tile_cycles);
      if (same_id) what = {what, ", one AWID"};
      env.note($sformatf("write throughput, %s: %0.3f beats per tile cycle (%0d bursts of %0d beats in %0d tile cycles)",
                         what, rate, bursts, beats, tile_cycles));
    endtask

    // W, R and AR rates between neighbors with every port at full speed
    task automatic channel_rates();
      axi_txn write;
      axi_txn reads[$];
      env.reset_all();
      env.full_speed_ports();
      env.wait_mesh(100);

      // Measure one long write, then read it back
      write = env.make(0, 1, AREA_DATA, 1);
      void'(env.fixed_shape(write, 8'd255, 3, BURST_INCR));
      write.addr[11:0] = '0;
      write.fill_data();
      foreach (write.wstrb[k]) write.wstrb[k] = 8'hFF;
      reads.push_back(write);
      measure_channel(0, "W", reads, "one 256-beat write");
      reads.delete();
      reads.push_back(env.make(0, 1, AREA_DATA, 0));
      void'(env.fixed_shape(reads[0], 8'd255, 3, BURST_INCR));
      reads[0].addr = write.addr;
      measure_channel(0, "R", reads, "one 256-beat read");

      // Measure single-beat reads back to back
      reads.delete();
      for (int i = 0; i < 32; i++) begin
        axi_txn read = env.make(0, 1, AREA_DATA, 0);
        void'(env.fixed_shape(read, 8'd0, 3, BURST_INCR));
        read.id = 8'(i);
        reads.push_back(read);
      end
      measure_channel(0, "AR", reads, "32 single-beat reads");
    endtask

    // Count the handshakes of one s_axi channel while the transactions run
    // The steady figure is taken over the second half of the handshakes, after the queues have filled.
    task automatic measure_channel(int source, string channel, axi_txn txns[$], string what);
      longint tile_at[$];
      longint mesh_at[$];
      longint tile_count = 0;
      int expected = 0;
      int half;
      real overall;
      real steady_tile;
      real steady_mesh;
      process monitor;
      tile_vif_t vif = env.vifs[source];
      foreach (txns[i]) expected += channel == "AR" ? 1 : txns[i].beats();
      fork
        begin
          monitor = process::self();
          forever begin
            bit taken;
            @(posedge vif.clk);
            tile_count++;
            case (channel)
              "W": taken = vif.s_wvalid && vif.s_wready;
              "R": taken = vif.s_rvalid && vif.s_rready;
              default: taken = vif.s_arvalid && vif.s_arready;
            endcase
            if (taken) begin
              tile_at.push_back(tile_count);
              mesh_at.push_back(tb_clock::mesh_cycle);
            end
          end
        end
      join_none
      wait (monitor != null);
      foreach (txns[i]) env.send(txns[i]);
      env.wait_quiet(what);
      monitor.kill();

      // Report the rates
      if (tile_at.size() != expected) begin
        env.fail($sformatf("%s: %0d %s handshakes counted, expected %0d", what, tile_at.size(), channel, expected));
        return;
      end
      half = expected / 2;
      overall = real'(expected) / real'(tile_at[expected-1] - tile_at[0] + 1);
      steady_tile = real'(expected - 1 - half) / real'(tile_at[expected-1] - tile_at[half]);
      steady_mesh = real'(mesh_at[expected-1] - mesh_at[half]) / real'(expected - 1 - half);
      env.note($sformatf("%s rate, %s: %0.3f per tile cycle over all %0d handshakes, %0.3f per tile cycle and %0.2f mesh cycles apart over the second half",
                         channel, what, overall, expected, steady_tile, steady_mesh));
    endtask

    // Out-of-mesh addresses complete with DECERR at the source, in ID order
    task automatic decerr();
      env.reset_all();
      env.randomize_ports();
      for (int t = 0; t < NT; t++) begin
        for (int i = 0; i < 12; i++) begin
          axi_txn txn;
          if (i % 2 == 0) txn = env.make_outside(t, chance(50));
          else txn = env.make(t, env.random_target(t), AREA_PATTERN, 0);
          txn.id = 8'($urandom_range(0, 2));
          env.send(txn);
        end
      end
      env.wait_quiet();
    endtask

    // SLVERR and DECERR from the target slave, per beat for reads
    task automatic slave_errors();
      env.reset_all();
      env.randomize_ports();
      for (int t = 0; t < NT; t++) begin
        for (int i = 0; i < 8; i++) begin
          area_e area = chance(50) ? AREA_SLVERR : AREA_DECERR;
          int target = env.random_target(t);
          axi_txn txn = env.make(t, target, area, chance(50));
          if (i % 2 == 0) begin
            void'(env.fixed_shape(txn, 7, 3, BURST_INCR));
            txn.addr[11:0] = 12'h800 - 12'(8 * $urandom_range(1, 7));
            if (txn.write) txn.fill_data();
          end
          env.send(txn);
          env.send(env.make(t, env.random_target(t), AREA_DATA, chance(50)));
        end
      end
      env.wait_quiet();
    endtask

    // A silent slave: SLVERR after NI_TIMEOUT, late response discarded
    task automatic timeout();
      int unsigned limit = 600;
      int source = 1;
      int target = 2;
      axi_txn silent_read;
      axi_txn silent_write;
      env.reset_all();
      env.short_drain();
      env.set_ni_timeout(limit);
      env.full_speed_ports();

      silent_read = env.make(source, target, AREA_SILENT, 0);
      silent_write = env.make(source, target, AREA_SILENT, 1);
      env.send(silent_read);
      env.send(silent_write);
      env.send(env.make(5, 9, AREA_SILENT, 0));
      env.wait_quiet("silent requests");

      // Release the held answers long after the timeout
      env.wait_mesh(200);
      foreach (env.slaves[t]) env.slaves[t].release_held();
      env.note("late responses released");
      env.wait_mesh(500);

      // Restore the default timeout, which long bursts under backpressure need
      env.set_ni_timeout(32'h1000);

      // Send traffic to the same tile once the hold has passed
      for (int i = 0; i < 6; i++) env.send(env.make(source, target, AREA_DATA, i[0]));
      env.send(env.make(5, 9, AREA_DATA, 0));
      env.wait_quiet("traffic after the timeouts");
      if (env.slaves[target].late_released == 0) env.fail("no late response was released");
    endtask

    // Zero-load figures between adjacent tiles, one transaction at a time
    task automatic ni_latency();
      int pairs[$] = '{5, 6, 6, 5, 5, 9, 9, 5, 0, 1, 15, 11};
      longint worst = 0;
      env.reset_all();
      env.full_speed_ports();
      env.wait_mesh(100);
      head_probe::enabled = 1;
      for (int i = 0; i < pairs.size(); i += 2) begin
        for (int write = 0; write < 2; write++) begin
          int source = pairs[i];
          int target = pairs[i+1];
          axi_txn txn = env.make(source, target, AREA_DATA, write[0]);
          lnc_pkg::msg_e request = write ? lnc_pkg::MSG_WRITE_REQ : lnc_pkg::MSG_READ_REQ;
          lnc_pkg::msg_e response = write ? lnc_pkg::MSG_WRITE_RESP : lnc_pkg::MSG_READ_RESP;
          longint there;
          longint back;
          void'(env.fixed_shape(txn, 0, 3, BURST_INCR));
          if (write[0]) txn.fill_data();
          head_probe::clear();
          env.send(txn);
          env.wait_quiet($sformatf("single %s from tile %0d to tile %0d", write ? "write" : "read", source, target));
          there = ni_to_ni(source, target, source, target, request);
          back = ni_to_ni(target, source, source, target, response);
          env.note($sformatf("NI to NI %0d cycles for the request, %0d for the response; ports %0d and %0d mesh cycles",
                             there, back, txn.land_cycle - txn.accept_cycle, txn.response_cycle - txn.land_cycle));
          if (there > worst) worst = there;
          if (back > worst) worst = back;
          env.wait_mesh(50);
        end
      end
      head_probe::enabled = 0;
      env.note($sformatf("NI to NI latency between adjacent tiles at most %0d mesh cycles, target 12", worst));
    endtask

    // Head valid on the destination's eject, minus valid on the source's inject, plus 2
    function longint ni_to_ni(int from, int to, int source, int target, lnc_pkg::msg_e msg);
      longint sent = head_probe::find(0, from, source, target, msg);
      longint arrived = head_probe::find(1, to, source, target, msg);
      longint cycles;
      if (msg == lnc_pkg::MSG_READ_RESP || msg == lnc_pkg::MSG_WRITE_RESP) begin
        sent = head_probe::find(0, from, target, source, msg);
        arrived = head_probe::find(1, to, target, source, msg);
      end
      if (sent < 0 || arrived < 0) begin
        env.fail($sformatf("%s head from tile %0d to tile %0d not seen at inject (%0d) or eject (%0d)", msg.name(),
                           from, to, sent, arrived));
        return 0;
      end
      cycles = arrived - sent + 2;
      if (cycles > 12) begin
        env.fail($sformatf("%s from tile %0d to tile %0d took %0d mesh cycles NI to NI, target 12", msg.name(), from,
                           to, cycles));
      end
      return cycles;
    endfunction

    // Mesh reset under traffic
    task automatic mesh_reset_traffic();
      env.reset_all();
      env.set_ni_timeout(32'h2000);
      env.short_drain();
      env.randomize_ports();
      env.generate_all(count(30), 0);
      env.wait_mesh(1500);
      env.mesh_reset(20);

      // Present requests in the first tile cycle after the reset
      for (int t = 0; t < NT; t += 5) begin
        fork
          automatic int tile = t;
          begin
            @(posedge env.vifs[tile].clk);
            env.send(env.make(tile, env.random_target(tile), AREA_PATTERN, 0));
            env.send(env.make(tile, env.random_target(tile), AREA_DATA, 1));
          end
        join_none
      end
      env.wait_generators();
      env.wait_quiet();
      for (int t = 0; t < NT; t++) env.reg_check(t, REG_NI_TIMEOUT, 32'h1000, "NI_TIMEOUT after the mesh reset");
      mesh_reset_after_traffic();
    endtask

    // Second mesh reset while the network is idle, then more traffic
    task automatic mesh_reset_after_traffic();
      env.mesh_reset(8);
      env.generate_all(10, 0);
      env.wait_generators();
      env.wait_quiet("traffic after the second mesh reset");
    endtask

    // Tile resets under traffic, one alone and two in quick succession
    task automatic tile_reset_traffic();
      int victim = $urandom_range(0, NT - 1);
      int twice = (victim + 1 + $urandom_range(0, NT - 2)) % NT;
      axi_txn first[$];
      env.reset_all();
      env.reg_write(victim, REG_CNT_THRESHOLD, 32'h1234_5678);
      env.reg_write(twice, REG_CNT_THRESHOLD, 32'h0BAD_F00D);
      env.short_drain();
      env.randomize_ports();
      env.generate_all(count(30), 0);
      env.wait_mesh(1500);

      first.push_back(env.make(victim, env.random_target(victim), AREA_PATTERN, 0));
      first.push_back(env.make(victim, env.random_target(victim), AREA_DATA, 1));
      env.tile_reset(victim, 16, first);
      env.wait_mesh(600);

      first.delete();
      first.push_back(env.make(twice, env.random_target(twice), AREA_PATTERN, 0));
      env.tile_reset(twice, 8);
      env.wait_tile(twice, 3);
      env.tile_reset(twice, 8, first);

      env.wait_generators();
      env.wait_quiet();
      env.reg_check(victim, REG_CNT_THRESHOLD, 32'h1234_5678, "CNT_THRESHOLD after a tile reset");
      env.reg_check(twice, REG_CNT_THRESHOLD, 32'h0BAD_F00D, "CNT_THRESHOLD after two tile resets");
    endtask

    // APB during a mesh reset completes with PSLVERR
    task automatic apb_mesh_reset();
      bit [31:0] rdata;
      bit slverr;
      bit aborted;
      env.reset_all();
      env.reg_check(3, REG_ID, 32'h4C4E_0001, "ID");

      env.note("accesses during a mesh reset");
      env.mesh_reset_request = 1;
      env.wait_mesh(40);
      fork
        begin
          for (int t = 0; t < NT; t++) begin
            fork
              automatic int tile = t;
              begin
                bit [31:0] data;
                bit error;
                bit cut;
                env.apbs[tile].access(0, REG_ID, 0, data, error, cut);
                if (!error || cut) env.fail($sformatf("tile %0d read in mesh reset: PSLVERR %0d", tile, error));
                env.apbs[tile].access(1, REG_CNT_THRESHOLD, 32'h55, data, error, cut);
                if (!error || cut) env.fail($sformatf("tile %0d write in mesh reset: PSLVERR %0d", tile, error));
              end
            join_none
          end
          wait fork;
        end
      join
      env.mesh_reset_request = 0;
      env.wait_mesh(40);
      for (int t = 0; t < NT; t++) env.reg_check(t, REG_CNT_THRESHOLD, 32'hFFFF_FFFF, "CNT_THRESHOLD after a refused write");

      // Access in the first tile cycle after the mesh reset, inside the refusal window
      env.mesh_reset_request = 1;
      env.wait_mesh(20);
      env.mesh_reset_request = 0;
      @(posedge env.mesh.clk);
      while (!env.mesh.rst_n) @(posedge env.mesh.clk);
      env.note("access in the first cycle after the mesh reset");
      env.reg_check(7, REG_ID, 32'h0, "ID in the first cycle after the mesh reset", 1);

      // Access once the window of three tile cycles and one mesh cycle has passed
      env.mesh_reset_request = 1;
      env.wait_mesh(20);
      env.mesh_reset_request = 0;
      @(posedge env.mesh.clk);
      while (!env.mesh.rst_n) @(posedge env.mesh.clk);
      env.wait_tile(7, 6);
      env.note("access six tile cycles after the mesh reset");
      env.reg_check(7, REG_ID, 32'h4C4E_0001, "ID six tile cycles after the mesh reset");
      env.wait_mesh(40);

      // Leave an access waiting when the mesh reset arrives
      for (int round = 0; round < 4; round++) begin
        int t = $urandom_range(0, NT - 1);
        bit write = round[0];
        env.note($sformatf("tile %0d %s waiting at the mesh reset", t, write ? "write" : "read"));
        fork
          begin
            env.apbs[t].access(write, REG_NI_TIMEOUT, 32'h0777, rdata, slverr, aborted);
          end
          begin
            @(posedge env.vifs[t].clk);
            while (!(env.vifs[t].psel && !env.vifs[t].penable)) @(posedge env.vifs[t].clk);
            env.mesh_reset_request = 1;
          end
        join
        if (!slverr || aborted) env.fail($sformatf("tile %0d access waiting at the mesh reset: PSLVERR %0d", t, slverr));
        env.wait_mesh(20);
        env.mesh_reset_request = 0;
        env.wait_mesh(40);
        env.reg_check(t, REG_NI_TIMEOUT, 32'h1000, "NI_TIMEOUT after the mesh reset");
      end
    endtask

    // Reset values and access types of the register map
    task automatic regs();
      env.reset_all();
      fork
        begin
          for (int t = 0; t < NT; t++) begin
            fork
              automatic int tile = t;
              check_tile_registers(tile);
            join_none
          end
          wait fork;
        end
      join

      // Check that values survive a tile reset but not a mesh reset
      env.set_ni_timeout(32'h1234);
      env.tile_reset(0);
      env.wait_mesh(20);
      env.reg_check(0, REG_NI_TIMEOUT, 32'h1234, "NI_TIMEOUT after a tile reset");
      env.reg_write(FAULT_TILE, REG_FAULT_SET, 32'hFFFF_FFFF);
      env.reg_check(FAULT_TILE, REG_FAULT_SET, 32'h0000_000F, "FAULT_SET");
      env.reg_check(FAULT_TILE, REG_FAULT_MAP, fault_map_reset(FAULT_TILE) | 32'h00F0_0000, "FAULT_MAP after FAULT_SET");
      env.mesh_reset(20);
      env.wait_mesh(20);
      env.reg_check(0, REG_NI_TIMEOUT, 32'h1000, "NI_TIMEOUT after a mesh reset");
      env.reg_check(FAULT_TILE, REG_FAULT_SET, 32'h0, "FAULT_SET after a mesh reset");
      env.reg_check(FAULT_TILE, REG_FAULT_MAP, fault_map_reset(FAULT_TILE), "FAULT_MAP after a mesh reset");
    endtask

    function bit [31:0] fault_map_reset(int t);
      bit [31:0] value = '0;
      value[24] = env.model.tile_dead[t];
      for (int p = 0; p < 4; p++) begin
        int nx = tile_x(t) + (p == 1) - (p == 3);
        int ny = tile_y(t) + (p == 2) - (p == 0);
        bit missing = nx < 0 || ny < 0 || nx >= MESH_X || ny >= MESH_Y;
        value[20+p] = !env.model.link_live(t, p);
        value[16+p] = missing || env.model.tile_dead[tile_of(nx, ny)];
        for (int q = 0; q < 4; q++) begin
          value[4*p+q] = missing ? 1'b1 : !env.model.link_live(tile_of(nx, ny), q);
        end
      end
      return value;
    endfunction

    // Reset depth of one VC, numbered with the normal VCs of a class ahead of its recovery VCs
    function bit [4:0] vc_depth_reset(int vc, bit local_port);
      int per_class = NORMAL_VCS + RECOVERY_VCS;
      if (vc >= 2 * per_class) return 0;
      if (vc % per_class < NORMAL_VCS) return 5'(NORMAL_DEPTH);
      return local_port ? 5'd0 : 5'(RECOVERY_DEPTH);
    endfunction

    function bit [31:0] vc_depth_register(int n, bit local_port);
      bit [31:0] value = '0;
      for (int k = 0; k < 4; k++) value[8*k+:5] = vc_depth_reset(4 * n + k, local_port);
      return value;
    endfunction

    function bit [31:0] build_info_reset();
      return {3'd0, 5'(RECOVERY_DEPTH), 3'd0, 5'(NORMAL_DEPTH), 2'(RECOVERY_VCS), 2'(NORMAL_VCS), 2'd0, 10'(FLIT_W)};
    endfunction

    function void register_list(int t, ref reg_info_t registers[$], ref bit [31:0] resets[$]);
      registers.push_back('{REG_ID, "ID", ACCESS_RO, 0});
      resets.push_back(32'h4C4E_0001);
      registers.push_back('{REG_TILE_INFO, "TILE_INFO", ACCESS_RO, 0});
      resets.push_back({15'd0, 1'b0, 4'(MESH_Y - 1), 4'(MESH_X - 1), 4'(tile_y(t)), 4'(tile_x(t))});
      registers.push_back('{REG_BUILD_INFO, "BUILD_INFO", ACCESS_RO, 0});
      resets.push_back(build_info_reset());
      registers.push_back('{REG_ROUTE_CFG, "ROUTE_CFG", ACCESS_RW, 32'h00FF_7FFF});
      resets.push_back(32'h0040_2680);
      registers.push_back('{REG_BIST_CFG, "BIST_CFG", ACCESS_RW, 32'h80FF_FFFF});
      resets.push_back(32'h0010_0400);
      registers.push_back('{REG_LINK_CFG, "LINK_CFG", ACCESS_RW, 32'h00FF_FFFF});
      resets.push_back(32'h0010_1840);
      registers.push_back('{REG_ERROR_WINDOW, "ERROR_WINDOW", ACCESS_RW, 32'h0000_FFFF});
      resets.push_back(32'h0000_1000);
      registers.push_back('{REG_NI_TIMEOUT, "NI_TIMEOUT", ACCESS_RW, 32'h0000_FFFF});
      resets.push_back(32'h0000_1000);
      registers.push_back('{REG_FAULT_MAP, "FAULT_MAP", ACCESS_RO, 0});
      resets.push_back(fault_map_reset(t));
      registers.push_back('{REG_FAULT_SET, "FAULT_SET", ACCESS_RW, 32'h0000_000F});
      resets.push_back(32'h0);
      for (int p = 0; p < 5; p++) begin
        registers.push_back('{12'(32'(REG_SLOT_STATUS) + 4 * p), $sformatf("SLOT_STATUS%0d", p), ACCESS_RO, 0});
        resets.push_back(32'h0000_0002);
      end
      for (int p = 0; p < 5; p++) begin
        for (int n = 0; n < 3; n++) begin
          registers.push_back('{12'(32'(REG_VC_DEPTH) + 16 * p + 4 * n), $sformatf("VC_DEPTH_%0d_%0d", p, n), ACCESS_RO, 0});
          resets.push_back(vc_depth_register(n, p == 0));
        end
      end
      for (int i = 0; i < 8; i++) begin
        registers.push_back('{12'(32'(REG_CNT_CRC_ERROR) + 4 * i), $sformatf("counter %0d", i), ACCESS_RO, 0});
        resets.push_back(32'h0);
      end
      registers.push_back('{REG_CNT_CLEAR, "CNT_CLEAR", ACCESS_W1C, 0});
      resets.push_back(32'h0);
      registers.push_back('{REG_CNT_THRESHOLD, "CNT_THRESHOLD", ACCESS_RW, 32'hFFFF_FFFF});
      resets.push_back(32'hFFFF_FFFF);
      registers.push_back('{REG_INT_STATUS, "INT_STATUS", ACCESS_W1C, 0});
      resets.push_back(32'h0);
      registers.push_back('{REG_INT_ENABLE, "INT_ENABLE", ACCESS_RW, 32'h0000_001F});
      resets.push_back(32'h0);
    endfunction

    task automatic check_tile_registers(int t);
      reg_info_t registers[$];
      bit [31:0] resets[$];
      bit [11:0] unlisted[$] = '{12'h00C, 12'h024, 12'h03C, 12'h048, 12'h07C, 12'h094, 12'h09C, 12'h0AC,
                                 12'h0BC, 12'h0EC, 12'h0F0, 12'h128, 12'h13C, 12'h148, 12'h800, 12'hFFC};
      bit [11:0] misaligned[$] = '{12'h001, 12'h012, 12'h023, 12'h147};
      register_list(t, registers, resets);

      // Check reset values
      foreach (registers[i]) env.reg_check(t, registers[i].addr, resets[i], registers[i].name);

      // Refuse unlisted and misaligned addresses
      foreach (unlisted[i]) begin
        env.reg_check(t, unlisted[i], 32'h0, "unlisted address", 1);
        env.reg_write(t, unlisted[i], 32'hFFFF_FFFF, 1);
      end
      foreach (misaligned[i]) begin
        env.reg_check(t, misaligned[i], 32'h0, "misaligned address", 1);
        env.reg_write(t, misaligned[i], 32'hFFFF_FFFF, 1);
      end
      env.reg_check(t, REG_NI_TIMEOUT, 32'h1000, "NI_TIMEOUT after a misaligned write");

      // Check access types
      foreach (registers[i]) begin
        bit [11:0] addr = registers[i].addr;
        case (registers[i].access)
          ACCESS_RO: begin
            env.reg_write(t, addr, 32'hFFFF_FFFF);
            env.reg_check(t, addr, resets[i], {registers[i].name, " after a write"});
          end
          ACCESS_W1C: begin
            env.reg_write(t, addr, 32'hFFFF_FFFF);
            env.reg_check(t, addr, 32'h0, {registers[i].name, " after writing ones"});
          end
          default: begin
            if (addr == REG_FAULT_SET) continue;
            if (addr == REG_ROUTE_CFG) begin
              env.reg_write(t, addr, 32'hFFFF_FFFF, 1);
              env.reg_check(t, addr, resets[i], "ROUTE_CFG after a write with K above 4");
              env.reg_write(t, addr, 32'hFFFF_CFFF);
              env.reg_check(t, addr, 32'h00FF_4FFF, "ROUTE_CFG with K 4");
            end else if (addr == REG_LINK_CFG) begin
              env.reg_write(t, addr, 32'hFFFF_FFFF);
              env.reg_check(t, addr, 32'h00FF_FFFF, "LINK_CFG");
            end else begin
              env.reg_write(t, addr, 32'hFFFF_FFFF);
              env.reg_check(t, addr, registers[i].writable, {registers[i].name, " after writing ones"});
              env.reg_write(t, addr, 32'h0);
              env.reg_check(t, addr, 32'h0, {registers[i].name, " after writing zeros"});
            end
            env.reg_write(t, addr, resets[i]);
            env.reg_check(t, addr, resets[i], {registers[i].name, " restored"});
          end
        endcase
      end
      env.note($sformatf("tile %0d registers checked", t));
    endtask

    // A 64-beat write cut by a tile reset leaves the rest running
    task automatic tile_reset_long_write();
      int source = $urandom_range(0, NT - 1);
      int target = (source + 7) % NT;
      axi_txn write;
      axi_txn first[$];
      env.reset_all();
      env.short_drain();
      env.randomize_ports();
      for (int t = 0; t < NT; t++) begin
        if (t != source) begin
          fork
            automatic int tile = t;
            env.traffic(tile, count(20), 0, top_config::window);
          join_none
        end
      end
      env.wait_mesh(400);
      env.masters[source].w_gap_percent = 60;
      write = env.make(source, target, AREA_DATA, 1);
      void'(env.fixed_shape(write, 63, 3, BURST_INCR));
      write.addr[11:0] = '0;
      write.fill_data();
      env.send(write);
      while (write.w_beats_sent < 20 || !write.accepted) env.wait_tile(source, 1);
      env.note($sformatf("tile %0d reset after %0d of 64 write beats", source, write.w_beats_sent));
      first.push_back(env.make(source, env.random_target(source), AREA_PATTERN, 0));
      env.tile_reset(source, 16, first);
      env.masters[source].w_gap_percent = 10;
      env.traffic(source, 10, 0, 4);
      env.wait_generators();
      env.wait_quiet();
      if (write.land_count != 0) env.fail("the cut write was performed");
    endtask

    // Old writes land before newer ones after a timeout or a tile reset
    task automatic reset_order();
      int target = 10;
      int source = 2;
      int blocker = 8;
      axi_txn old_write;
      axi_txn new_write;
      axi_txn old_cut;
      axi_txn new_cut;
      addr_t written[2];
      env.reset_all();
      env.short_drain();
      env.set_ni_timeout(600);
      env.randomize_ports();
      env.slaves[target].stall_cycles = 600;

      // Time out a write, then write the same address again
      block_target(blocker, target);
      old_write = env.make(source, target, AREA_DATA, 1, 3);
      void'(env.fixed_shape(old_write, 7, 3, BURST_INCR));
      old_write.addr[11:0] = 12'h040;
      old_write.fill_data();
      old_write.reset_hit = 1;
      env.send(old_write);
      while (!old_write.done) env.wait_mesh(1);
      env.note($sformatf("old write answered %s", resp_name(old_write.got_resp[0])));
      new_write = env.make(source, target, AREA_DATA, 1, 3);
      void'(env.fixed_shape(new_write, 7, 3, BURST_INCR));
      new_write.addr = old_write.addr;
      new_write.fill_data();
      env.send(new_write);
      written[0] = old_write.addr;
      env.wait_quiet("timed-out write and its successor");

      // Cut a write off by a tile reset of its initiator, then write again
      block_target(blocker, target);
      old_cut = env.make(source, target, AREA_DATA, 1, 4);
      void'(env.fixed_shape(old_cut, 3, 3, BURST_INCR));
      old_cut.addr[11:0] = 12'h080;
      old_cut.fill_data();
      env.send(old_cut);
      while (old_cut.w_beats_sent < old_cut.beats() || !old_cut.accepted) env.wait_tile(source, 1);
      env.wait_mesh(50);
      env.tile_reset(source);
      new_cut = env.make(source, target, AREA_DATA, 1, 4);
      void'(env.fixed_shape(new_cut, 3, 3, BURST_INCR));
      new_cut.addr = old_cut.addr;
      new_cut.fill_data();
      env.send(new_cut);
      written[1] = old_cut.addr;
      env.wait_quiet("cut write and its successor");

      // Read both addresses back once everything has drained
      env.wait_mesh(2000);
      env.model.settle();
      foreach (written[i]) begin
        axi_txn read = env.make(source, target, AREA_DATA, 0);
        void'(env.fixed_shape(read, 7, 3, BURST_INCR));
        read.addr = written[i];
        env.send(read);
      end
      env.wait_quiet("read-back");
      env.note($sformatf("old write landed %0d times, cut write %0d times", old_write.land_count, old_cut.land_count));
    endtask

    // Stall the target's AW channel and queue writes behind it
    task automatic block_target(int blocker, int target);
      axi_txn stall = env.make(blocker, target, AREA_STALL, 1);
      stall.reset_hit = 1;
      env.send(stall);
      while (env.slaves[target].stall_count == 0) env.wait_mesh(1);
      for (int t = 0; t < NT; t++) begin
        if (t == blocker || t == 2 || t == target) continue;
        if (t % 3 == 0) begin
          axi_txn filler = env.make(t, target, AREA_DATA, 1);
          void'(env.fixed_shape(filler, 63, 3, BURST_INCR));
          filler.addr[11:0] = '0;
          filler.fill_data();
          filler.reset_hit = 1;
          env.send(filler);
        end
      end
      env.wait_mesh(100);
    endtask

    // Error counters, their threshold and the timeout interrupt
    task automatic error_counters();
      int decerrs[NT];
      int slverrs[NT];
      int watched = 4;
      int timed = 3;
      env.reset_all();
      env.randomize_ports();
      env.reg_write(watched, REG_CNT_THRESHOLD, 2);
      env.reg_write(watched, REG_INT_ENABLE, 32'h08);
      for (int t = 0; t < NT; t++) begin
        int errors = $urandom_range(1, 4);
        for (int i = 0; i < errors; i++) begin
          axi_txn slave_error = env.make(t, env.random_target(t), AREA_SLVERR, chance(50), 1);
          void'(env.fixed_shape(slave_error, 8'($urandom_range(0, 7)), 3, BURST_INCR));
          slave_error.addr[11:0] = 12'h900;
          if (slave_error.write) slave_error.fill_data();
          env.send(env.make_outside(t, chance(50)));
          env.send(slave_error);
        end
      end
      env.wait_quiet("error traffic");

      // Count one error per transaction at its initiator
      foreach (env.scoreboard.by_key[key]) begin
        axi_txn txn = env.scoreboard.by_key[key];
        bit [1:0] last = txn.got_resp[txn.got_resp.size()-1];
        bit decerr = 0;
        bit slverr = 0;
        foreach (txn.got_resp[k]) begin
          if (txn.got_resp[k] == DECERR) decerr = 1;
          if (txn.got_resp[k] == SLVERR) slverr = 1;
        end
        if (txn.write || last != OKAY || decerr || slverr) begin
          if (decerr) decerrs[txn.source]++;
          else if (slverr) slverrs[txn.source]++;
        end
      end
      for (int t = 0; t < NT; t++) begin
        env.reg_check(t, REG_CNT_DECERR, decerrs[t], "CNT_DECERR");
        env.reg_check(t, REG_CNT_SLVERR, slverrs[t], "CNT_SLVERR");
        env.reg_check(t, REG_CNT_TIMEOUT, 0, "CNT_TIMEOUT");
      end
      env.reg_check(watched, REG_INT_STATUS, 32'h08, "INT_STATUS after reaching CNT_THRESHOLD");
      if (env.vifs[watched].irq !== 1'b1) env.fail($sformatf("tile %0d irq low with COUNTER_LIMIT enabled", watched));
      env.reg_write(watched, REG_INT_STATUS, 32'h08);
      env.wait_tile(watched, 4);
      env.reg_check(watched, REG_INT_STATUS, 32'h0, "INT_STATUS after its clear");
      if (env.vifs[watched].irq !== 1'b0) env.fail($sformatf("tile %0d irq high after INT_STATUS was cleared", watched));
      env.reg_write(watched, REG_CNT_CLEAR, 32'h60);
      env.reg_check(watched, REG_CNT_DECERR, 0, "CNT_DECERR after CNT_CLEAR");
      env.reg_check(watched, REG_CNT_SLVERR, 0, "CNT_SLVERR after CNT_CLEAR");

      // Time out a read and check its count and interrupt
      env.short_drain();
      env.set_ni_timeout(600);
      env.reg_write(timed, REG_INT_ENABLE, 32'h10);
      env.send(env.make(timed, env.random_target(timed), AREA_SILENT, 0));
      env.wait_quiet("silent read");
      env.wait_tile(timed, 4);
      env.reg_check(timed, REG_CNT_TIMEOUT, 1, "CNT_TIMEOUT");
      env.reg_check(timed, REG_INT_STATUS, 32'h10, "INT_STATUS after a timeout");
      if (env.vifs[timed].irq !== 1'b1) env.fail($sformatf("tile %0d irq low after a timeout", timed));
      env.reg_write(timed, REG_INT_STATUS, 32'h10);
      env.wait_tile(timed, 4);
      if (env.vifs[timed].irq !== 1'b0) env.fail($sformatf("tile %0d irq high after the timeout was cleared", timed));
      foreach (env.slaves[t]) env.slaves[t].release_held();
      env.wait_mesh(200);
    endtask


    // Flits that carry n beats of one request or response
    function int data_flits(int beats);
      int chunks = FLIT_W / 64;
      return chunks == 1 ? 2 * beats : (beats + chunks - 2) / (chunks - 1);
    endfunction

    // Mean flits of a paced transaction, its request and response together
    // make_quick with up to 8 beats gives INCR of 1 to 8 beats four times in five
    // and WRAP of 2 or 4 beats otherwise.
    function real quick_flits();
      int chunks = FLIT_W / 64;
      real data = 0.1 * data_flits(2) + 0.1 * data_flits(4);
      for (int beats = 1; beats <= 8; beats++) data += 0.1 * data_flits(beats);
      return real'((3 + chunks - 1) / chunks + 1) + data;
    endfunction

    // Offered load of use case 1, in transactions per tile and mesh cycle
    function real uc1_rate();
      real load = 0.1;
      int unsigned percent;
      if ($value$plusargs("load_percent=%d", percent)) load = real'(percent) / 100.0;
      return load / quick_flits();
    endfunction

    // Paced traffic from every live tile, with the latency of every packet
    task automatic traffic_phase(string what, int per_tile, real rate, int base, int hot, int hot_percent,
                                 output real mean, output real load);
      head_probe::start_measure();
      link_watch::clear_counts();
      for (int t = 0; t < NT; t++) begin
        if (env.model.tile_dead[t]) continue;
        fork
          automatic int source = t;
          env.paced_traffic(source, per_tile, rate, base + source, hot, hot_percent);
        join_none
      end
      env.wait_mesh(2);
      env.wait_generators();
      load = head_probe::offered_load();
      env.wait_quiet(what);
      head_probe::measuring = 0;
      mean = head_probe::mean_latency();
      env.note($sformatf("%s: offered %0.3f flits per tile and cycle, %0d packets, mean latency %0.1f, worst %0d mesh cycles",
                         what, load, head_probe::latency_count, mean, head_probe::latency_worst));
    endtask

    // Shorter probe budgets bring the DECERR and drain bounds within a short run
    task automatic short_route_all();
      env.short_drain();
      env.probe_ttl = 32;
      env.backoff_limit = 16;
    endtask

    // Use case 1 with dead links from the fuses at boot
    task automatic uc1_fuses(bit hotspot);
      // Fuse one link on 2 x 2, where any two dead links split the ring of four
      int dead_links = NT >= 64 ? 6 : NT > 4 ? 2 : 1;
      int per_tile = count(NT >= 64 ? 40 : 30);
      real rate = uc1_rate();
      int base = $urandom();
      int pattern_seed = $urandom();
      int hot = hotspot ? tile_of(MESH_X / 2, MESH_Y / 2) : -1;
      int hot_percent = NT >= 64 ? 10 : 30;
      real clean_mean;
      real clean_load;
      real faulty_mean;
      real faulty_load;
      real ratio;
      longint faulty_packets;
      longint switched;
      bit [31:0] counts[NT][8];

      // Measure the fault-free mesh
      env.full_speed_ports();
      env.reset_all();
      env.note($sformatf("%0d transactions per tile at %0.4f per mesh cycle, %0.2f flits each%s", per_tile, rate,
                         quick_flits(), hotspot ? $sformatf(", %0d%% to tile %0d", hot_percent, hot) : ""));
      traffic_phase("fault-free", per_tile, rate, base, hot, hot_percent, clean_mean, clean_load);

      // Fuse dead links and offer the same traffic again
      process::self().srandom(pattern_seed);
      if (!env.draw_dead_links(dead_links, 2)) return;
      env.apply_fuses();
      env.note($sformatf("fuses:%s", env.model.describe_faults()));
      env.mesh_reset(20);
      env.wait_mesh(50);
      env.model.circuit_overload = $test$plusargs("over_capacity");
      traffic_phase($sformatf("%0d dead links", dead_links), per_tile, rate, base, hot, hot_percent, faulty_mean,
                    faulty_load);
      faulty_packets = head_probe::latency_count;
      switched = link_watch::circuit_packets;
      env.print_probe_traffic("dead links");
      if (env.model.circuit_overload) begin
        env.note($sformatf("load above the circuit capacity: %0d transactions around the faults ended with SLVERR by NI_TIMEOUT",
                           env.scoreboard.over_capacity_timeouts));
      end
      env.model.circuit_overload = 0;

      // Compare the means
      ratio = clean_mean == 0.0 ? 0.0 : faulty_mean / clean_mean;
      env.note($sformatf("mean latency %0.1f fault-free, %0.1f with %0d dead links, ratio %0.2f (target at most 2 on 8 x 8)",
                         clean_mean, faulty_mean, dead_links, ratio));
      print_figure(ratio, clean_mean, faulty_mean, dead_links, switched, faulty_packets);
      // Hold the ratio to its target where the specification sets it, on 8 x 8
      if (clean_mean == 0.0 || (NT >= 64 && ratio > 2.0)) begin
        env.fail($sformatf("mean latency with %0d dead links is %0.2f times the fault-free mean, target at most 2",
                           dead_links, ratio));
      end
      env.read_counters(counts);
      env.print_counters(counts);
      if (env.counter_total(counts, 4) != 0) env.fail("a link died in a run without deaths in operation");

      decerr_targets(NT < 64);
      report_decerr("fused-off and cut-off tiles");
    endtask

    // Latency figure of a use case 1 run
    // A packet counts as switched when a probe of its first attempt crosses a link.
    function void print_figure(real ratio, real clean_mean, real faulty_mean, int dead_links, longint switched,
                               longint packets);
      $display("FIGURE top_%s ratio %0.2f, mean %0.1f mesh cycles fault-free and %0.1f with %0d dead links, %0d of %0d packets switched to a circuit, target 2",
               name, ratio, clean_mean, faulty_mean, dead_links, switched, packets);
    endfunction

    // Worst DECERR of the requests to unreachable tiles against the bound
    function void report_decerr(string what);
      env.note($sformatf("%s: %0d requests ended with DECERR, worst %0d mesh cycles NI to NI, DECERR bound %0d",
                         what, decerr_measured, decerr_worst, env.decerr_bound()));
      if (decerr_measured == 0) env.fail($sformatf("%s: no DECERR was measured", what));
      else if (decerr_worst > env.decerr_bound()) begin
        env.fail($sformatf("%s: worst DECERR %0d mesh cycles, bound %0d", what, decerr_worst, env.decerr_bound()));
      end
    endfunction

    // A fused-off router and a cut-off tile as destinations, one request at a time
    task automatic decerr_targets(bit short_route);
      bit saved_h[(MESH_X-1)*MESH_Y] = env.model.link_dead_h;
      bit saved_v[MESH_X*(MESH_Y-1)] = env.model.link_dead_v;
      int fused = -1;
      int cut_off = -1;
      int sources[$];
      int through = -1;

      // Pick both tiles so that the rest stays connected
      repeat (200) begin
        int f = $urandom_range(0, NT - 1);
        int c = $urandom_range(0, NT - 1);
        if (f == c) continue;
        env.model.link_dead_h = saved_h;
        env.model.link_dead_v = saved_v;
        env.model.tile_dead[f] = 1;
        for (int d = 0; d < 4; d++) env.model.set_link(c, d, 1, 0);
        if (env.others_connected(c) && env.model.worst_detour() <= 3) begin
          fused = f;
          cut_off = c;
          break;
        end
        env.model.tile_dead[f] = 0;
        env.model.refresh();
      end
      if (fused < 0) begin
        env.fail("no fused-off and cut-off tile keep the rest of the mesh connected");
        return;
      end
      env.apply_fuses();
      env.note($sformatf("tile %0d fused off, tile %0d cut off, fuses:%s", fused, cut_off, env.model.describe_faults()));
      env.mesh_reset(20);
      env.wait_mesh(50);
      if (short_route) short_route_all();
      env.note($sformatf("DECERR bound %0d mesh cycles", env.decerr_bound()));

      // Requests from three live tiles, from the cut-off tile, and to itself
      while (sources.size() < 3 && sources.size() < NT - 2) begin
        int t = $urandom_range(0, NT - 1);
        if (t != fused && t != cut_off && !(t inside {sources})) sources.push_back(t);
      end
      foreach (sources[i]) begin
        decerr_check(sources[i], fused, i % 2 == 0);
        decerr_check(sources[i], cut_off, i % 2 == 1);
      end
      decerr_check(cut_off, sources[0], 0);
      decerr_check(cut_off, fused, 1);
      single(cut_off, cut_off, 1, "cut-off tile to its own target");

      // A detour between connected tiles at zero load
      for (int s = 0; s < NT && through < 0; s++) begin
        for (int t = 0; t < NT; t++) begin
          if (env.model.connected(s, t) && env.model.switch_router(s, t) != t) begin
            single(s, t, 0, "read around the faults");
            single(s, t, 1, "write around the faults");
            through = s;
            break;
          end
        end
      end
    endtask

    // One transaction alone, with the outcome the model predicts
    task automatic single(int source, int target, bit write, string what);
      axi_txn txn = env.make_quick(source, target, AREA_DATA, write, 4);
      env.send(txn);
      env.wait_done(txn, 20000, what);
      env.wait_quiet($sformatf("%s, tile %0d to tile %0d", what, source, target));
    endtask

    // DECERR within the bound: request head on inject to notice head on eject,
    // and the AXI handshake to the response with 150 cycles for both crossings
    task automatic decerr_check(int source, int target, bit write);
      axi_txn txn = env.make_quick(source, target, AREA_DATA, write, 4);
      lnc_pkg::msg_e msg = write ? lnc_pkg::MSG_WRITE_REQ : lnc_pkg::MSG_READ_REQ;
      longint bound = env.decerr_bound();
      longint sent;
      longint noticed = -1;
      longint answered;
      head_probe::clear();
      head_probe::enabled = 1;
      txn.decerr_required = 1;
      env.send(txn);
      if (!txn.unreachable) env.fail($sformatf("tile %0d is reachable from tile %0d in the model", target, source));
      env.wait_done(txn, 30000, "unreachable target");
      env.wait_quiet($sformatf("%s from tile %0d to unreachable tile %0d", write ? "write" : "read", source, target));
      head_probe::enabled = 0;
      sent = head_probe::find(0, source, source, target, msg);
      for (int i = 0; i < head_probe::head[1][source].size(); i++) begin
        lnc_pkg::head_t fields = lnc_pkg::head_t'(head_probe::head[1][source][i]);
        if (fields.ptype == lnc_pkg::PKT_NOTICE && head_probe::cycle[1][source][i] >= sent) begin
          noticed = head_probe::cycle[1][source][i];
          break;
        end
      end
      answered = (write ? txn.response_cycle : txn.first_beat_cycle) - txn.accept_cycle;
      if (sent < 0 || noticed < 0) begin
        env.fail($sformatf("%s: request head at cycle %0d, no error notice ejected at tile %0d", txn.describe(), sent,
                           source));
        return;
      end
      env.note($sformatf("DECERR %0d mesh cycles NI to NI, %0d at the ports, bound %0d", noticed - sent + 2, answered,
                         bound));
      decerr_measured++;
      if (noticed - sent + 2 > decerr_worst) decerr_worst = noticed - sent + 2;
      if (noticed - sent + 2 > bound) begin
        env.fail($sformatf("%s: error notice %0d mesh cycles after the request head, DECERR bound %0d", txn.describe(),
                           noticed - sent + 2, bound));
      end
      if (answered > bound + 150) begin
        env.fail($sformatf("%s: DECERR %0d mesh cycles after the request was accepted, bound %0d plus 150",
                           txn.describe(), answered, bound));
      end
    endtask

    // Use case 1 in operation: links and a router die under traffic
    // The same paced traffic runs first on the fault-free mesh, so that the
    // latency with the deaths can be compared with it.
    task automatic uc1_kill();
      int per_tile = count(NT >= 64 ? 40 : 30);
      int link_count = NT >= 64 ? 4 : 2;
      int router = -1;
      int link_tiles[$];
      int link_directions[$];
      int tiles[$];
      int directions[$];
      int base;
      real clean_mean;
      real clean_load;
      real faulty_mean;
      real faulty_load;
      longint faulty_packets;
      longint switched;

      // Draw the deaths so that the rest stays connected
      repeat (200) begin
        link_tiles.delete();
        link_directions.delete();
        router = $urandom_range(0, NT - 1);
        while (link_tiles.size() < link_count) begin
          int t = $urandom_range(0, NT - 1);
          int d = chance(50) ? 1 : 2;
          int there = env.model.neighbor_of(t, d);
          if (there < 0 || t == router || there == router || !env.model.link_live(t, d)) continue;
          env.model.set_link(t, d, 1, 1);
          link_tiles.push_back(t);
          link_directions.push_back(d);
        end
        for (int d = 0; d < 4; d++) env.model.set_link(router, d, 1, 1);
        if (env.others_connected(router) && env.model.worst_detour() <= 3) begin
          env.model.clear_kills();
          break;
        end
        env.model.clear_kills();
        router = -1;
      end
      if (router < 0) begin
        env.fail("no deaths keep the rest of the mesh connected");
        return;
      end

      // Measure the same traffic on the fault-free mesh
      base = $urandom();
      env.reset_all();
      if (NT < 64) short_route_all();
      env.randomize_ports();
      traffic_phase("fault-free", per_tile, uc1_rate(), base, -1, 0, clean_mean, clean_load);

      // Offer it again and kill the links one by one, then the router's four links
      env.mesh_reset(20);
      env.wait_mesh(50);
      if (NT < 64) short_route_all();
      begin
        string links = "";
        foreach (link_tiles[i]) begin
          links = {links, $sformatf(" %0d-%0d", link_tiles[i], env.model.neighbor_of(link_tiles[i], link_directions[i]))};
        end
        env.note($sformatf("%0d transactions per tile; links%s, then router %0d, will die", per_tile, links, router));
      end
      head_probe::start_measure();
      link_watch::clear_counts();
      for (int t = 0; t < NT; t++) begin
        fork
          automatic int source = t;
          env.paced_traffic(source, per_tile, uc1_rate(), base + source, -1, 0);
        join_none
      end
      env.wait_mesh(NT >= 64 ? 1200 : 800);
      foreach (link_tiles[i]) begin
        env.kill_link(link_tiles[i], link_directions[i], $sformatf("link %0d-%0d", link_tiles[i],
                                                                   env.model.neighbor_of(link_tiles[i], link_directions[i])));
        env.wait_mesh(500);
      end
      for (int d = 0; d < 4; d++) begin
        tiles.push_back(router);
        directions.push_back(d);
      end
      env.kill_links(tiles, directions, $sformatf("router %0d", router));
      env.wait_mesh(2);
      env.wait_generators();
      faulty_load = head_probe::offered_load();
      env.wait_quiet("traffic through the deaths");
      head_probe::measuring = 0;
      faulty_mean = head_probe::mean_latency();
      faulty_packets = head_probe::latency_count;
      switched = link_watch::circuit_packets;
      env.note($sformatf("deaths in operation: offered %0.3f flits per tile and cycle, %0d packets, mean latency %0.1f, worst %0d mesh cycles",
                         faulty_load, faulty_packets, faulty_mean, head_probe::latency_worst));
      env.check_drain("after the deaths");
      env.print_probe_traffic("deaths in operation");
      print_figure(clean_mean == 0.0 ? 0.0 : faulty_mean / clean_mean, clean_mean, faulty_mean, link_count + 4,
                   switched, faulty_packets);
      if (clean_mean == 0.0 || faulty_mean == 0.0) env.fail("a traffic phase measured no packet");

      // Requests to and from the cut-off router, each DECERR within the bound
      for (int i = 0; i < 3; i++) begin
        int other = $urandom_range(0, NT - 1);
        if (other == router) other = (other + 1) % NT;
        decerr_check(other, router, i % 2);
        decerr_check(router, other, i % 2 == 0);
      end
      report_decerr("requests to and from the cut-off router");

      // Send traffic around the dead links
      for (int t = 0; t < NT; t++) begin
        fork
          automatic int source = t;
          env.paced_traffic(source, 8, uc1_rate(), $urandom(), -1, 0);
        join_none
      end
      env.wait_mesh(2);
      env.wait_generators();
      env.wait_quiet("traffic around the dead links");
      check_death_registers();
    endtask

    // Count and state of the deaths in every tile's registers
    task automatic check_death_registers();
      bit [31:0] counts[NT][8];
      env.read_counters(counts);
      env.print_counters(counts);
      for (int t = 0; t < NT; t++) begin
        int died = 0;
        bit [3:0] own_dead;
        for (int d = 0; d < 4; d++) begin
          died += link_force::cut[t][d];
          own_dead[d] = !env.model.link_live(t, d);
        end
        if (counts[t][4] != died) begin
          env.fail($sformatf("tile %0d CNT_LINK_DEATH reads %0d, expected %0d", t, counts[t][4], died));
        end
        check_field(t, REG_INT_STATUS, 32'h1, died != 0, "INT_STATUS.LINK_DIED");
        check_field(t, REG_FAULT_MAP, 32'h00F0_0000, 32'(own_dead) << 20, "FAULT_MAP.OWN_DEAD");
      end
    endtask

    task automatic check_field(int t, bit [11:0] addr, bit [31:0] mask, bit [31:0] expected, string what);
      bit [31:0] rdata;
      bit slverr;
      env.reg_access(t, 0, addr, 0, rdata, slverr);
      if ((rdata & mask) != (expected & mask)) begin
        env.fail($sformatf("tile %0d %s reads %h, expected %h", t, what, rdata & mask, expected & mask));
      end
    endtask

    // Use case 3: CRC errors on the link wires at a fixed rate
    task automatic uc3_crc();
      int per_tile = count(40);
      int unsigned interval = 50;
      bit stop = 0;
      bit [31:0] counts[NT][8];
      longint flipped;
      longint crc_errors;
      longint replays;
      void'($value$plusargs("crc_interval=%d", interval));
      env.reset_all();
      env.randomize_ports();
      env.note($sformatf("%0d transactions per tile, one word with 1 to 3 flipped bits every %0d mesh cycles", per_tile,
                         interval));

      // Flip bits of the next word on a random link direction
      fork
        while (!stop) begin
          int t = $urandom_range(0, NT - 1);
          int p = $urandom_range(0, 3);
          env.wait_mesh(interval);
          if (env.model.neighbor_of(t, p) >= 0 && link_force::flip_bits[t][p] == 0) begin
            link_force::flip_bits[t][p] = $urandom_range(1, 3);
          end
        end
      join_none
      env.generate_all(per_tile, 1);
      env.wait_mesh(2);
      env.wait_generators();
      env.wait_quiet("traffic under CRC errors");
      stop = 1;
      foreach (link_force::flip_bits[t, p]) link_force::flip_bits[t][p] = 0;
      env.wait_mesh(100);

      // Check that every corrupted word was counted and replayed
      flipped = link_force::total_flipped();
      env.read_counters(counts);
      env.print_counters(counts);
      crc_errors = env.counter_total(counts, 0);
      replays = env.counter_total(counts, 1);
      env.note($sformatf("%0d words corrupted, CNT_CRC_ERROR %0d, CNT_REPLAY %0d", flipped, crc_errors, replays));
      if (flipped == 0) env.fail("no link word was corrupted");
      if (crc_errors != flipped) env.fail($sformatf("CNT_CRC_ERROR totals %0d, %0d words were corrupted", crc_errors,
                                                    flipped));
      if (replays == 0 || replays > 2 * flipped) env.fail($sformatf("CNT_REPLAY totals %0d for %0d corrupted words",
                                                                   replays, flipped));
      if (env.counter_total(counts, 4) != 0) env.fail("a link died under the CRC errors");
      if (env.counter_total(counts, 3) != 0 || env.counter_total(counts, 7) != 0) begin
        env.fail("CRC errors poisoned flits or timed out transactions");
      end
    endtask

    // Use case 3: a link dies under a worm, then under a circuit
    task automatic uc3_cut();
      int y = 1;
      int source = tile_of(0, y);
      int target = tile_of(MESH_X - 1, y);
      int west = tile_of(1, y);
      int east = tile_of(2, y);
      int cut_tile = -1;
      int cut_port = -1;
      axi_txn worm;
      env.reset_all();
      short_route_all();
      env.full_speed_ports();

      // Cut the link under the body of a long write
      worm = long_write(source, target);
      link_watch::watch(source, target, 1);
      env.send(worm);
      cut_when_crossed(worm, east, 3, cut_tile, cut_port);
      if (cut_tile < 0) return;
      env.wait_done(worm, 30000, "write cut under its body");
      env.wait_quiet("write cut under its body");

      // Route around the dead link
      // Nothing else is in flight, so what follows must not be cut.
      env.scoreboard.cut_until = -1;
      single(source, target, 1, "write around the dead link");
      single(source, target, 0, "read around the dead link");

      // Cut a hop of the detour under the next long write
      worm = long_write(source, target);
      link_watch::watch(source, target, 1);
      env.send(worm);
      cut_tile = -1;
      while (!worm.done && cut_tile < 0) begin
        foreach (link_watch::crossed_tile[i]) begin
          int t = link_watch::crossed_tile[i];
          int p = link_watch::crossed_port[i];
          if (tile_y(t) == y && p == 3) continue;
          if (link_watch::body_flits[t][p] >= 6 && !link_watch::tail_seen[t][p]) begin
            cut_tile = t;
            cut_port = p;
            break;
          end
        end
        if (cut_tile < 0) env.wait_mesh(1);
      end
      if (cut_tile < 0) begin
        env.fail($sformatf("%s completed before a detour hop carried six body flits", worm.describe()));
        return;
      end
      env.kill_link(cut_tile, cut_port, $sformatf("detour hop %0d-%0d under a circuit", cut_tile,
                                                    env.model.neighbor_of(cut_tile, cut_port)));
      worm.expected_resp[0] = SLVERR;
      worm.expect_land = 0;
      worm.cut_hit = 0;
      env.wait_done(worm, 30000, "write cut on its detour");
      env.wait_quiet("write cut on its detour");

      // Route around both dead links
      env.scoreboard.cut_until = -1;
      single(source, target, 1, "write around both dead links");
      single(source, target, 0, "read around both dead links");
      env.check_drain("after the cuts");
      env.print_probe_traffic("cuts");
    endtask

    // A 256-beat write that ends with SLVERR and never lands, once a death cuts it
    function axi_txn long_write(int source, int target);
      axi_txn write = env.make_quick(source, target, AREA_DATA, 1, 1);
      void'(env.fixed_shape(write, 255, 3, BURST_INCR));
      write.addr[11:0] = '0;
      write.fill_data();
      foreach (write.wstrb[k]) write.wstrb[k] = 8'hFF;
      return write;
    endfunction

    // Cut the link into tile at port once six body flits of the write have crossed it
    task automatic cut_when_crossed(axi_txn write, int tile, int port, output int cut_tile, output int cut_port);
      cut_tile = -1;
      cut_port = -1;
      while (!write.done && !link_watch::tail_seen[tile][port] && link_watch::body_flits[tile][port] < 6) env.wait_mesh(1);
      if (write.done || link_watch::tail_seen[tile][port]) begin
        env.fail($sformatf("%s passed tile %0d port %0d before it could be cut", write.describe(), tile, port));
        return;
      end
      env.kill_link(tile, port, $sformatf("link %0d-%0d under a worm", tile, env.model.neighbor_of(tile, port)));
      write.expected_resp[0] = SLVERR;
      write.expect_land = 0;
      write.cut_hit = 0;
      cut_tile = tile;
      cut_port = port;
    endtask

    // Cycles from a forced death to the fault map, measured on a spare link
    task automatic force_latency(output longint latency, output longint link_latency);
      int tile = tile_of(MESH_X - 1, MESH_Y - 1);
      longint planned;
      env.fresh_mesh();
      router_watch::enabled = 1;
      planned = tb_clock::mesh_cycle + 8;
      router_watch::arm(tile, 0, planned);
      env.wait_mesh(40);
      router_watch::enabled = 0;
      latency = router_watch::map_dead[tile][0] - router_watch::applied_cycle[tile][0];
      link_latency = router_watch::link_dead[tile][0] - router_watch::applied_cycle[tile][0];
      env.note($sformatf("forced death of tile %0d north: forced at %0d, link dead at %0d, fault map at %0d",
                         tile, router_watch::applied_cycle[tile][0], router_watch::link_dead[tile][0],
                         router_watch::map_dead[tile][0]));
      if (!router_watch::applied[tile][0] || router_watch::map_dead[tile][0] < 0 ||
          router_watch::link_dead[tile][0] < 0) begin
        env.fail("a forced link death never reached the link or the fault map");
        latency = -1;
      end
    endtask

    // Request or response of one round of the reroute tests
    function axi_txn reroute_txn(int source, int target, bit write, int page);
      axi_txn txn = env.make_quick(source, target, AREA_DATA, write, 1);
      void'(env.fixed_shape(txn, write ? 8'd3 : 8'd7, 3, BURST_INCR));
      txn.addr = page_addr(source, target, page);
      txn.id = 8'(page);
      if (write) txn.fill_data();
      return txn;
    endfunction

    function addr_t page_addr(int source, int target, int page);
      return make_addr(tile_field(target), AREA_DATA, source, page, 12'h200);
    endfunction

    // Kill the XY port of a head offset cycles after the cycle in which it wins its VC there
    // The head's timing at zero load comes from a first transaction of the same
    // shape, from its head on the source's inject to its VC grant at the router
    // (ovc[port].va_valid). The second transaction's port dies offset cycles
    // after that grant, where the death is the first cycle of the router's
    // fault map that shows it. No flit has then left on the link, so the packet
    // must switch to a circuit and complete with OKAY, exactly once.
    // With by_link the death is the first cycle of the router's link that shows
    // it, which is one cycle ahead of the fault map and is the one the
    // allocator acts on. Every round prints the case its head reached, and a
    // round fails unless it reached wanted.
    task automatic reroute(int offset, reroute_case_e wanted = REROUTE_ANY, bit by_link = 0);
      int source = tile_of(0, 0);
      int target = tile_of(MESH_X - 1, MESH_Y - 2);
      string kinds[4] = '{"read request", "write request", "read response", "write response"};
      longint latency;
      longint link_latency;
      int reached_count[reroute_case_e];
      if (MESH_X < 4 || MESH_Y < 3) $fatal(1, "the reroute tests need at least 4 x 3 tiles");
      env.reset_all();
      env.full_speed_ports();
      force_latency(latency, link_latency);
      if (latency < 0) return;
      env.note($sformatf("forced death reaches the fault map %0d cycles after the force", latency));
      if (by_link) begin
        env.note($sformatf("forced death reaches the link %0d cycles after the force", link_latency));
        latency = link_latency;
      end
      head_probe::enabled = 1;
      for (int kind = 0; kind < 4; kind++) begin
        bit write = kind[0];
        bit response = kind >= 2;
        int router = response ? tile_of(MESH_X - 2, tile_y(target)) : tile_of(1, 0);
        int direction = response ? 3 : 1;
        int neighbor = env.model.neighbor_of(router, direction);
        int from = response ? target : source;
        int head_source = response ? target : source;
        int head_target = response ? source : target;
        lnc_pkg::msg_e msg = response ? (write ? lnc_pkg::MSG_WRITE_RESP : lnc_pkg::MSG_READ_RESP) :
            (write ? lnc_pkg::MSG_WRITE_REQ : lnc_pkg::MSG_READ_REQ);
        string what = $sformatf("%s, %s port of tile %0d toward tile %0d, %s %0d cycles after the VC grant",
                                kinds[kind], direction == 1 ? "east" : "west", router, neighbor,
                                death_name(by_link), offset);
        axi_txn first;
        axi_txn second;
        longint injected;
        longint granted;
        longint lead;
        longint death;
        longint shown;
        longint head_grant;
        reroute_case_e reached;
        bit [1:0] seen;

        // Time the head on a clean mesh
        env.fresh_mesh(SHORT_ROUTE_CFG, 2000);
        router_watch::enabled = 1;
        first = reroute_txn(source, target, write, 2 * kind);
        env.send(first);
        env.wait_done(first, 20000, "timing run");
        env.wait_quiet($sformatf("timing run of the %s", kinds[kind]));
        injected = head_probe::find(0, from, head_source, head_target, msg);
        granted = injected < 0 ? -1 : router_watch::first_grant(router, direction, injected);
        if (injected < 0 || granted < 0) begin
          env.fail($sformatf("%s: head injected at %0d, VC grant at tile %0d at %0d; the timing is unknown", what,
                             injected, router, granted));
          continue;
        end
        lead = granted - injected;
        env.note($sformatf("%s: head injected at %0d wins its VC at tile %0d %0d cycles later", kinds[kind], injected,
                           router, lead));

        // Send the same shape again and kill the port at the planned cycle
        env.fresh_mesh(SHORT_ROUTE_CFG, 2000);
        router_watch::enabled = 1;
        link_watch::port_flits[neighbor][(direction+2)%4] = 0;
        second = reroute_txn(source, target, write, 2 * kind + 1);
        env.send(second);
        injected = -1;
        while (injected < 0 && !second.done) begin
          env.wait_mesh(1);
          injected = head_probe::find(0, from, head_source, head_target, msg);
        end
        if (injected < 0) begin
          env.fail($sformatf("%s: %s completed before its head was seen", what, second.describe()));
          continue;
        end
        death = injected + lead + offset;
        if (death - latency < tb_clock::mesh_cycle + 1) begin
          env.fail($sformatf("%s: the death at cycle %0d needs a force at %0d, which has passed", what, death,
                             death - latency));
          continue;
        end
        router_watch::arm(router, direction, death - latency);
        while (!router_watch::applied[router][direction]) env.wait_mesh(1);
        env.model.set_link(router, direction, 1, 1);
        env.wait_done(second, 20000, what);
        env.wait_quiet(what);
        router_watch::enabled = 0;

        // Check that the death came as planned and nothing crossed the dead link
        if (by_link) begin
          env.note($sformatf("%s: VC grants at%s cycles from the planned one, link dead at %0d (planned %0d), map at %0d",
                             kinds[kind], router_watch::grants_near(router, direction, injected + lead),
                             router_watch::link_dead[router][direction], death,
                             router_watch::map_dead[router][direction]));
        end else begin
          env.note($sformatf("%s: VC grants at%s cycles from the planned one, map dead at %0d (planned %0d), link at %0d",
                             kinds[kind], router_watch::grants_near(router, direction, injected + lead),
                             router_watch::map_dead[router][direction], death,
                             router_watch::link_dead[router][direction]));
        end
        shown = by_link ? router_watch::link_dead[router][direction] : router_watch::map_dead[router][direction];
        if (shown != death) begin
          env.fail($sformatf("%s: the death showed at cycle %0d, planned %0d; the offset was not reached", what, shown,
                             death));
        end

        // Name the case the head reached, from its grant, the flits past the link and the outcome
        seen = second.got_resp.size() == 0 ? OKAY : second.got_resp[0];
        foreach (second.got_resp[k]) if (second.got_resp[k] != OKAY) seen = second.got_resp[k];
        head_grant = router_watch::first_grant(router, direction, injected);
        if (link_watch::port_flits[neighbor][(direction+2)%4] != 0) reached = REROUTE_LEFT;
        else if (head_grant < 0) reached = REROUTE_REFUSED;
        else if (second.done && seen == OKAY && second.land_count == 1) reached = REROUTE_WON;
        else reached = REROUTE_LOST;
        reached_count[reached]++;
        env.note($sformatf("%s: %s (VC grant %s, link dead at %0d)", kinds[kind], reroute_case_name(reached),
                           head_grant < 0 ? "none" : $sformatf("at %0d", head_grant),
                           router_watch::link_dead[router][direction]));
        if (wanted != REROUTE_ANY && reached != wanted) begin
          env.fail($sformatf("%s: reached the case of a %s, not that of a %s", what, reroute_case_name(reached),
                             reroute_case_name(wanted)));
        end
        if (link_watch::port_flits[neighbor][(direction+2)%4] != 0) begin
          env.fail($sformatf("%s: %0d flits reached tile %0d over the killed link, so the packet was not kept whole",
                             what, link_watch::port_flits[neighbor][(direction+2)%4], neighbor));
        end

        // Check the outcome at the ports
        if (!second.done || seen != OKAY || second.land_count != 1) begin
          env.fail($sformatf("%s: %s expected OKAY with its data once, seen %s at cycle %0d, performed %0d times",
                             what, second.describe(), second.done ? resp_name(seen) : "no response",
                             second.response_cycle, second.land_count));
        end else begin
          env.note($sformatf("%s: OKAY after %0d mesh cycles, performed once", kinds[kind],
                             second.response_cycle - second.accept_cycle));
        end
      end
      head_probe::enabled = 0;

      // Report the cases over the four rounds
      foreach (reached_count[value]) begin
        env.note($sformatf("case reached in %0d of 4 rounds: %s", reached_count[value], reroute_case_name(value)));
      end
      if (wanted != REROUTE_ANY && !(reached_count.exists(wanted) && reached_count[wanted] == 4)) begin
        env.fail($sformatf("the case of a %s was not reached in every round", reroute_case_name(wanted)));
      end
    endtask

    // DECERR notices whose XY port at the switch router is dead
    // A fused-off tile, then a tile cut off by its four links, each with the link
    // that the notice would take toward the sources fused dead as well.
    task automatic notice_dead_port();
      longint worst = 0;
      longint bound;
      for (int phase = 0; phase < 2; phase++) begin
        int target;
        int sources[$];
        int switch_tile = -1;
        int notices = 0;
        string what;
        if (MESH_X < 4 || MESH_Y < 3) $fatal(1, "the notice test needs at least 4 x 3 tiles");

        // Fuse the unreachable tile and the notice's port
        env.model.clear_faults();
        if (phase == 0) begin
          target = tile_of(MESH_X - 1, 2);
          env.model.tile_dead[target] = 1;
          env.model.set_link(tile_of(MESH_X - 2, 1), 1, 1, 0);
          for (int x = 0; x < MESH_X - 1; x++) sources.push_back(tile_of(x, 0));
          what = $sformatf("fused-off tile %0d", target);
        end else begin
          target = tile_of(1, 2);
          for (int d = 0; d < 4; d++) env.model.set_link(target, d, 1, 0);
          env.model.set_link(tile_of(1, 1), 1, 1, 0);
          for (int x = 2; x < MESH_X; x++) sources.push_back(tile_of(x, 0));
          what = $sformatf("cut-off tile %0d", target);
        end
        env.apply_fuses();
        if (phase == 0) env.reset_all();
        else env.mesh_reset(20);
        env.wait_mesh(50);
        short_route_all();
        env.set_ni_timeout(2000);
        env.full_speed_ports();
        bound = env.decerr_bound();
        env.note($sformatf("%s, fuses:%s, DECERR bound %0d mesh cycles", what, env.model.describe_faults(), bound));

        // Check that every notice meets a dead XY port at the switch router
        if (!env.others_connected(target)) env.fail($sformatf("%s: the other tiles are not connected", what));
        foreach (sources[i]) begin
          int here = env.model.switch_router(sources[i], target);
          int back = env.model.xy_direction(here, sources[i]);
          if (switch_tile < 0) switch_tile = here;
          if (here != switch_tile || back < 0 || env.model.link_live(here, back)) begin
            env.fail($sformatf("%s: request from tile %0d switches at tile %0d, whose port %0d toward it is live",
                               what, sources[i], here, back));
            return;
          end
        end
        begin
          string names = "";
          foreach (sources[i]) names = {names, $sformatf(" %0d", sources[i])};
          env.note($sformatf("%s: requests from tiles%s switch at tile %0d, whose XY ports toward them are dead", what,
                             names, switch_tile));
        end

        // Send reads and writes one at a time
        foreach (sources[i]) begin
          for (int write = 0; write < 2; write++) begin
            longint cycles;
            notice_check(sources[i], target, write[0], bound, cycles);
            if (cycles > worst) worst = cycles;
            notices++;
          end
        end
        env.reg_check(switch_tile, REG_CNT_NOTICE, notices, $sformatf("CNT_NOTICE of switch router %0d", switch_tile));
        env.reg_check(switch_tile, REG_CNT_DROPPED, 0, $sformatf("CNT_DROPPED of switch router %0d", switch_tile));
      end
      if (worst > 0) begin
        env.note($sformatf("DECERR through a dead notice port at most %0d mesh cycles NI to NI, bound %0d", worst,
                           bound));
      end else begin
        env.note($sformatf("no DECERR notice came through a dead notice port, bound %0d", bound));
      end
    endtask

    // One request to an unreachable tile: DECERR, the notice within the bound
    // Returns the cycles from the request head on inject to the notice head on eject, plus 2.
    function longint notice_cycles(int source, int target, lnc_pkg::msg_e msg);
      longint sent = head_probe::find(0, source, source, target, msg);
      if (sent < 0) return -1;
      for (int i = 0; i < head_probe::head[1][source].size(); i++) begin
        lnc_pkg::head_t fields = lnc_pkg::head_t'(head_probe::head[1][source][i]);
        if (fields.ptype == lnc_pkg::PKT_NOTICE && head_probe::cycle[1][source][i] >= sent)
          return head_probe::cycle[1][source][i] - sent + 2;
      end
      return -1;
    endfunction

    task automatic notice_check(int source, int target, bit write, longint bound, output longint cycles);
      axi_txn txn = env.make_quick(source, target, AREA_DATA, write, 4);
      lnc_pkg::msg_e msg = write ? lnc_pkg::MSG_WRITE_REQ : lnc_pkg::MSG_READ_REQ;
      longint answered;
      bit [1:0] seen;
      head_probe::clear();
      head_probe::enabled = 1;
      env.send(txn);
      if (!txn.unreachable) env.fail($sformatf("tile %0d is reachable from tile %0d in the model", target, source));
      env.wait_done(txn, 30000, "unreachable target");
      env.wait_quiet($sformatf("%s from tile %0d to unreachable tile %0d", write ? "write" : "read", source, target));
      head_probe::enabled = 0;
      cycles = notice_cycles(source, target, msg);
      answered = (write ? txn.response_cycle : txn.first_beat_cycle) - txn.accept_cycle;
      seen = txn.got_resp.size() == 0 ? OKAY : txn.got_resp[0];
      if (seen != DECERR) begin
        env.fail($sformatf("%s: expected DECERR within %0d mesh cycles, seen %s at cycle %0d after %0d cycles",
                           txn.describe(), bound, resp_name(seen), txn.response_cycle, answered));
      end
      if (cycles < 0) begin
        env.fail($sformatf("%s: no error notice reached tile %0d", txn.describe(), source));
        return;
      end
      env.note($sformatf("tile %0d to tile %0d %s: DECERR notice %0d mesh cycles NI to NI, %0d at the ports, bound %0d",
                         source, target, write ? "write" : "read", cycles, answered, bound));
      if (cycles > bound) begin
        env.fail($sformatf("%s: error notice %0d mesh cycles after the request head, DECERR bound %0d", txn.describe(),
                           cycles, bound));
      end
      if (answered > bound + 150) begin
        env.fail($sformatf("%s: DECERR %0d mesh cycles after the request was accepted, bound %0d plus 150",
                           txn.describe(), answered, bound));
      end
    endtask

    // K changed through the registers while circuits are set up around fused links
    // Every tile, or one tile next to a dead link, is written in turn, so tiles
    // disagree on K for the length of each round of writes. A probe carries the K
    // of its switch router, so nothing may be lost, doubled or reordered.
    task automatic k_change(bit one_tile, bit detours, bit fixed_faults = 0);
      int per_tile = count(45);
      real rate = uc1_rate();
      int values[$] = '{0, 4, 1, 3, 2, 0, 4, 2, 1, 3};
      int tiles[$];
      int changes = 0;
      longint mixed_probes = 0;
      real mean;
      real load;
      bit done = 0;

      // Fuse dead links as in use case 1, or twice as many so that circuits run longer than K hops
      if (fixed_faults) fuse_detour_links();
      else if (!env.draw_dead_links(NT <= 4 ? 1 : detours ? 4 : 2, detours ? 3 : 2)) return;
      env.apply_fuses();
      env.full_speed_ports();
      env.reset_all();
      env.stall_limit = 3 * env.drain_bound() + 32'h1000 + 64;
      if (one_tile) begin
        for (int t = 0; t < NT && tiles.size() == 0; t++) begin
          for (int d = 0; d < 4; d++) begin
            if (env.model.neighbor_of(t, d) >= 0 && !env.model.link_live(t, d)) begin
              tiles.push_back(t);
              break;
            end
          end
        end
      end else begin
        for (int t = 0; t < NT; t++) tiles.push_back(t);
      end
      env.note($sformatf("fuses:%s; K changes in %s while %0d transactions per tile run", env.model.describe_faults(),
                         one_tile ? $sformatf("tile %0d", tiles[0]) : "every tile", per_tile));

      // Change K in turn while the traffic runs
      fork
        begin
          env.wait_mesh(150);
          for (int v = 0; !done; v++) begin
            int value = values[v%values.size()];
            longint probes_before = link_watch::probes;
            longint started = tb_clock::mesh_cycle;
            int k_of[NT];
            string written = "";
            tiles.shuffle();
            foreach (tiles[i]) begin
              // Every other round gives each tile a K of its own
              int k = one_tile || v % 2 == 0 ? value : $urandom_range(0, 4);
              env.reg_write(tiles[i], REG_ROUTE_CFG, ROUTE_CFG_RESET & ~(32'h7 << K_LSB) | (32'(k) << K_LSB));
              k_of[tiles[i]] = k;
            end
            if (!one_tile) for (int t = 0; t < NT; t++) written = {written, $sformatf(" %0d", k_of[t])};
            changes++;
            if (!one_tile) begin
              longint during = link_watch::probes - probes_before;
              env.note($sformatf("K by tile%s written in %0d mesh cycles, %0d probe hops meanwhile", written,
                                 tb_clock::mesh_cycle - started, during));
              env.wait_mesh(60);
              mixed_probes += v % 2 == 1 ? link_watch::probes - probes_before : during;
            end else begin
              // The other tiles keep the reset K of 2
              env.wait_mesh(200);
              if (value != 2) mixed_probes += link_watch::probes - probes_before;
              env.note($sformatf("K %0d in tile %0d for %0d mesh cycles, %0d probe hops meanwhile", value, tiles[0],
                                 tb_clock::mesh_cycle - started, link_watch::probes - probes_before));
            end
          end
        end
      join_none
      traffic_phase("traffic through the K changes", per_tile, rate, $urandom(), -1, 0, mean, load);
      done = 1;
      env.print_probe_traffic("K changes");

      // Check that the changes fell inside the traffic and met circuits
      env.note($sformatf("%0d K changes during the traffic, %0d probe hops while the tiles disagreed", changes,
                         mixed_probes));
      if (changes < 4) env.fail($sformatf("only %0d K changes fell inside the traffic", changes));
      if (mixed_probes == 0) env.fail("no probe crossed a link while K was being changed");
      foreach (env.scoreboard.by_key[key]) begin
        axi_txn txn = env.scoreboard.by_key[key];
        foreach (txn.got_resp[k]) begin
          if (txn.got_resp[k] != OKAY) begin
            env.fail($sformatf("%s between connected tiles answered %s", txn.describe(), resp_name(txn.got_resp[k])));
            break;
          end
        end
      end
    endtask

    // Links 0-4, 3-7, 4-5 and 13-14 of the 4 x 4 mesh, which leave tile 4 one live link
    function void fuse_detour_links();
      if (MESH_X != 4 || MESH_Y != 4) $fatal(1, "the fixed detour links are those of the 4 x 4 mesh");
      env.model.clear_faults();
      env.model.set_link(0, 2, 1, 0);
      env.model.set_link(3, 2, 1, 0);
      env.model.set_link(4, 1, 1, 0);
      env.model.set_link(13, 1, 1, 0);
    endfunction

    // Transactions of one initiator that are accepted and not yet answered
    function int open_at(int source);
      int open = 0;
      foreach (env.scoreboard.by_key[key]) begin
        axi_txn txn = env.scoreboard.by_key[key];
        if (txn.source == source && !txn.done && !txn.abandoned) open++;
      end
      return open;
    endfunction

    // A late answer never completes a later use of its tag
    // The target slave keeps one answer past NI_TIMEOUT. The initiator then
    // fills all 64 tags with requests to other tiles, so the timed-out tag is in
    // use again when the late answer is released. Requests to other tiles are
    // used because the target holds later requests from the same tile until its
    // slave has answered the old one.
    task automatic stale_response();
      int source = tile_of(1, 0);
      int target = tile_of(2, 1);
      int late = 0;
      env.reset_all();
      env.short_drain();
      env.set_ni_timeout(600);
      env.full_speed_ports();
      for (int phase = 0; phase < 2; phase++) begin
        bit write = phase[0];
        axi_txn silent = env.make(source, target, AREA_SILENT, write);
        axi_txn later[$];
        int most = 0;
        longint start;
        string what = write ? "write" : "read";

        // Let one request time out
        void'(env.fixed_shape(silent, 3, 3, BURST_INCR));
        if (write) silent.fill_data();
        env.send(silent);
        env.wait_done(silent, 3000, $sformatf("silent %s", what));
        env.note($sformatf("silent %s answered %s after %0d mesh cycles", what,
                           silent.got_resp.size() == 0 ? "nothing" : resp_name(silent.got_resp[0]),
                           silent.response_cycle - silent.accept_cycle));

        // Fill every tag with slow requests to the other tiles
        foreach (env.slaves[t]) begin
          env.slaves[t].latency_min = t == target ? 0 : 150;
          env.slaves[t].latency_max = t == target ? 0 : 250;
        end
        for (int i = 0; i < 96; i++) begin
          int other = $urandom_range(0, NT - 1);
          axi_txn txn;
          while (other == target) other = $urandom_range(0, NT - 1);
          txn = env.make_quick(source, other, chance(60) ? AREA_DATA : AREA_PATTERN, chance(40), 4);
          txn.id = 8'(i);
          later.push_back(txn);
          env.send(txn);
        end
        start = tb_clock::mesh_cycle;
        while (most < 64 && tb_clock::mesh_cycle - start < 4000) begin
          int open = open_at(source);
          if (open > most) most = open;
          env.wait_mesh(1);
        end
        env.note($sformatf("%0d transactions of tile %0d open at once after the timeout", most, source));
        if (most < 64) begin
          env.fail($sformatf("tile %0d never had all 64 tags in use after the timed-out %s, so no tag was reused",
                             source, what));
        end

        // Release the late answer into the reused tag
        env.slaves[target].release_held();
        late++;
        env.note($sformatf("late %s answer released with %0d transactions open", what, open_at(source)));
        env.wait_quiet($sformatf("requests around the late %s answer", what));
        foreach (env.slaves[t]) begin
          env.slaves[t].latency_min = 0;
          env.slaves[t].latency_max = 0;
        end

        // Check that the target serves the initiator again
        for (int i = 0; i < 4; i++) env.send(env.make_quick(source, target, AREA_DATA, i[0], 4));
        env.wait_quiet($sformatf("requests to tile %0d after the late %s answer", target, what));
        env.reg_check(source, REG_CNT_LATE, late, "CNT_LATE");
        env.reg_check(source, REG_CNT_TIMEOUT, late, "CNT_TIMEOUT");
      end
    endtask

    // A write that times out is performed, if at all, before later requests to its tile
    // The target slave takes the old write and keeps it unperformed past
    // NI_TIMEOUT. It performs it once the later request has reached the target
    // NI, so the target must issue the later request only after it.
    task automatic timeout_write_order();
      int source = tile_of(1, 0);
      int target = tile_of(2, 2 % MESH_Y);
      axi_txn old_write;
      axi_txn new_write;
      axi_txn first_read;
      axi_txn second_read;
      axi_txn final_read;
      env.reset_all();
      env.short_drain();
      env.set_ni_timeout(600);
      env.full_speed_ports();
      head_probe::enabled = 1;

      // Hold an old write past the timeout, then write the same address again
      old_write = order_write(source, target, 12'h100);
      held_write(old_write);
      new_write = order_write(source, target, 12'h100);
      new_write.addr = old_write.addr;
      send_and_release(new_write, lnc_pkg::MSG_WRITE_REQ);
      env.wait_quiet("old write held past its timeout, then a new write to its address");
      order_note(old_write, new_write);
      final_read = order_read(source, target, old_write.addr);
      env.wait_quiet("read-back of the new write");
      compare_beats(final_read, new_write.wdata, "the new write's data",
                    $sformatf("%s after the new %s", final_read.describe(), new_write.describe()));

      // Hold another old write, then read its address twice
      old_write = order_write(source, target, 12'h400);
      held_write(old_write);
      first_read = order_read_only(source, target, old_write.addr);
      send_and_release(first_read, lnc_pkg::MSG_READ_REQ);
      env.wait_quiet("old write held past its timeout, then a read of its address");
      second_read = order_read_only(source, target, old_write.addr);
      env.send(second_read);
      unmask(second_read);
      env.wait_quiet("second read of the timed-out write's address");
      if (old_write.land_count != 0 && first_read.land_count != 0 && old_write.land_cycle > first_read.land_cycle) begin
        env.fail($sformatf("timed-out %s was performed at cycle %0d, after the later %s issued at cycle %0d",
                           old_write.describe(), old_write.land_cycle, first_read.describe(), first_read.land_cycle));
      end
      if (!first_read.done || first_read.got_resp.size() == 0 || first_read.got_resp[0] != OKAY) begin
        env.fail($sformatf("%s after the timed-out %s: expected OKAY, seen %s", first_read.describe(),
                           old_write.describe(),
                           first_read.got_resp.size() == 0 ? "no response" : resp_name(first_read.got_resp[0])));
      end else if (!same_beats(first_read, first_read.expected_data) && !same_beats(first_read, old_write.wdata)) begin
        env.fail($sformatf("%s after the timed-out %s returned neither the old value nor the write's data",
                           first_read.describe(), old_write.describe()));
      end
      compare_beats(second_read, first_read.got_data, "what the first read returned", second_read.describe());
      env.note($sformatf("first read after the timed-out write returned %s",
                         same_beats(first_read, old_write.wdata) ? "its data" : "the value before it"));
      head_probe::enabled = 0;
      env.reg_check(source, REG_CNT_LATE, 2, "CNT_LATE after two late write responses");
    endtask

    // Four full beats at a fixed offset of one page
    function axi_txn order_write(int source, int target, bit [11:0] offset);
      axi_txn write = env.make_quick(source, target, AREA_DATA, 1, 1);
      void'(env.fixed_shape(write, 3, 3, BURST_INCR));
      write.addr[11:0] = offset;
      write.fill_data();
      foreach (write.wstrb[k]) write.wstrb[k] = 8'hFF;
      return write;
    endfunction

    function axi_txn order_read_only(int source, int target, addr_t addr);
      axi_txn read = env.make_quick(source, target, AREA_DATA, 0, 1);
      void'(env.fixed_shape(read, 3, 3, BURST_INCR));
      read.addr = addr;
      return read;
    endfunction

    // A read of four full beats, checked here rather than by the model
    function axi_txn order_read(int source, int target, addr_t addr);
      axi_txn read = order_read_only(source, target, addr);
      env.send(read);
      unmask(read);
      return read;
    endfunction

    function void unmask(axi_txn read);
      foreach (read.expected_mask[k]) read.expected_mask[k] = '0;
    endfunction

    function bit same_beats(axi_txn read, bit [63:0] values[]);
      if (read.got_data.size() != read.beats() || values.size() != read.beats()) return 0;
      foreach (values[k]) if (read.got_data[k] != values[k]) return 0;
      return 1;
    endfunction

    function void compare_beats(axi_txn read, bit [63:0] values[], string what, string where);
      if (!read.done || read.got_resp.size() == 0 || read.got_resp[0] != OKAY) begin
        env.fail($sformatf("%s: expected OKAY with %s, seen %s", where, what,
                           read.got_resp.size() == 0 ? "no response" : resp_name(read.got_resp[0])));
      end else if (!same_beats(read, values)) begin
        env.fail($sformatf("%s: expected %s, seen %p instead of %p", where, what, read.got_data, values));
      end
    endfunction

    // Send a write that the target slave takes and keeps past the timeout
    task automatic held_write(axi_txn write);
      env.slaves[decode_tile(write.addr)].hold_writes = 1;
      env.send(write);
      write.expected_resp[0] = SLVERR;
      write.timeout_expected = 1;
      env.wait_done(write, 3000, "held write");
      env.note($sformatf("held %s answered %s after %0d mesh cycles", write.describe(),
                         write.got_resp.size() == 0 ? "nothing" : resp_name(write.got_resp[0]),
                         write.response_cycle - write.accept_cycle));
      head_probe::clear();
    endtask

    // Send a later request and let the slave perform the held write once the request has reached the target NI
    task automatic send_and_release(axi_txn later, lnc_pkg::msg_e msg);
      longint start;
      longint arrived = -1;
      env.send(later);
      if (!later.write) unmask(later);
      start = tb_clock::mesh_cycle;
      while (arrived < 0 && tb_clock::mesh_cycle - start < 6000) begin
        env.wait_mesh(1);
        arrived = head_probe::find(1, later.target, later.source, later.target, msg);
      end
      if (arrived < 0) env.fail($sformatf("%s never reached the target NI", later.describe()));
      else env.note($sformatf("%s reached the target NI %0d mesh cycles after its handshake", later.describe(),
                              arrived - later.accept_cycle));
      env.wait_mesh(100);
      env.slaves[later.target].release_held_writes();
      env.note("held write performed and answered");
    endtask

    // The held write must be performed before the later write, or never
    function void order_note(axi_txn old_write, axi_txn new_write);
      env.note($sformatf("old write performed %0d times (cycle %0d), new write %s, performed %0d times (cycle %0d)",
                         old_write.land_count, old_write.land_cycle,
                         new_write.got_resp.size() == 0 ? "unanswered" : resp_name(new_write.got_resp[0]),
                         new_write.land_count, new_write.land_cycle));
      if (old_write.land_count != 0 && new_write.land_count != 0 && old_write.land_cycle > new_write.land_cycle) begin
        env.fail($sformatf("timed-out %s was performed at cycle %0d, after the later %s at cycle %0d",
                           old_write.describe(), old_write.land_cycle, new_write.describe(), new_write.land_cycle));
      end
    endfunction

    // A fused-off tile answers DECERR itself and its target stays silent
    // Destinations keep a live XY path here, so the test needs no detour.
    task automatic fused_tile();
      int dead = 5;
      env.pick_through_faults = 0;
      env.model.tile_dead[dead] = 1;
      env.apply_fuses();
      env.reset_all();
      env.reg_check(dead, REG_ID, 32'h4C4E_0001, "ID of the fused-off tile");
      env.reg_check(dead, REG_FAULT_MAP, fault_map_reset(dead), "FAULT_MAP of the fused-off tile");
      for (int p = 0; p < 4; p++) begin
        int neighbor = p == 0 ? dead - MESH_X : p == 1 ? dead + 1 : p == 2 ? dead + MESH_X : dead - 1;
        env.reg_check(neighbor, REG_FAULT_MAP, fault_map_reset(neighbor), "FAULT_MAP next to the fused-off tile");
      end
      env.randomize_ports();
      env.generate_all(count(20), 0);
      env.wait_generators();
      env.wait_quiet();
    endtask

    // Use case 1 load beside a tile cut off by its four fused links
    // The connected tiles run the use case 1 traffic among themselves, and
    // several of them send reads and writes to the cut-off tile meanwhile. Each
    // of those must end with DECERR within the DECERR bound, never with SLVERR
    // from the timeout, and the rest with OKAY.
    axi_txn unreachable_sent[$];
    int     unreachable_running;

    task automatic uc1_unreachable();
      int per_tile = count(NT >= 64 ? 20 : 40);
      int per_source = 4;
      int source_count = NT >= 64 ? 6 : 4;
      real rate = uc1_rate();
      int cut_off = -1;
      int sources[$];
      int base = $urandom();
      longint bound;
      longint worst_network = 0;
      longint worst_port = 0;
      int decerrs[NT];
      bit [31:0] counts[NT][8];

      // Pick an inner tile whose four links can go without splitting the others
      repeat (200) begin
        int candidate = tile_of($urandom_range(MESH_X > 2, MESH_X - 1 - (MESH_X > 2)),
                                $urandom_range(MESH_Y > 2, MESH_Y - 1 - (MESH_Y > 2)));
        env.model.clear_faults();
        for (int d = 0; d < 4; d++) env.model.set_link(candidate, d, 1, 0);
        if (env.others_connected(candidate) && env.model.worst_detour() <= 3) begin
          cut_off = candidate;
          break;
        end
      end
      if (cut_off < 0) begin
        env.fail("no tile can be cut off without splitting the rest of the mesh");
        return;
      end
      env.apply_fuses();
      env.full_speed_ports();
      env.reset_all();
      env.stall_limit = 3 * env.drain_bound() + 32'h1000 + 64;
      bound = env.decerr_bound();
      while (sources.size() < source_count) begin
        int t = $urandom_range(0, NT - 1);
        if (t != cut_off && !(t inside {sources})) sources.push_back(t);
      end
      begin
        string names = "";
        foreach (sources[i]) names = {names, $sformatf(" %0d", sources[i])};
        env.note($sformatf("tile %0d cut off, fuses:%s; %0d transactions per connected tile at %0.4f per mesh cycle",
                           cut_off, env.model.describe_faults(), per_tile, rate));
        env.note($sformatf("%0d requests each from tiles%s to tile %0d, DECERR bound %0d mesh cycles, NI_TIMEOUT %0d",
                           per_source, names, cut_off, bound, env.scoreboard.ni_timeout));
      end

      // Run the load and the requests to the cut-off tile together
      head_probe::clear();
      head_probe::enabled = 1;
      head_probe::start_measure();
      link_watch::clear_counts();
      unreachable_sent.delete();
      for (int t = 0; t < NT; t++) begin
        if (t == cut_off) continue;
        fork
          automatic int source = t;
          env.paced_traffic(source, per_tile, rate, base + source, -1, 0);
        join_none
      end
      foreach (sources[i]) begin
        fork
          automatic int source = sources[i];
          unreachable_requests(source, cut_off, per_source);
        join_none
      end
      env.wait_mesh(2);
      env.wait_generators();
      while (unreachable_running != 0) env.wait_mesh(16);
      env.note($sformatf("use case 1 load offered %0.3f flits per tile and cycle", head_probe::offered_load()));
      env.wait_quiet("load and requests to the cut-off tile");
      head_probe::measuring = 0;
      head_probe::enabled = 0;
      env.print_probe_traffic("cut-off tile");

      // Check every request to the cut-off tile against the DECERR bound
      foreach (unreachable_sent[i]) begin
        axi_txn txn = unreachable_sent[i];
        longint network = notice_after(txn);
        longint port = (txn.write ? txn.response_cycle : txn.first_beat_cycle) - txn.accept_cycle;
        bit [1:0] seen = txn.got_resp.size() == 0 ? OKAY : txn.got_resp[0];
        if (!txn.done || seen != DECERR) begin
          env.fail($sformatf("%s to the cut-off tile: expected DECERR, seen %s at cycle %0d after %0d mesh cycles",
                             txn.describe(), txn.done ? resp_name(seen) : "no response", txn.response_cycle, port));
          continue;
        end
        decerrs[txn.source]++;
        if (port > worst_port) worst_port = port;
        if (network < 0) begin
          env.fail($sformatf("%s answered DECERR with no error notice at tile %0d's local port", txn.describe(),
                             txn.source));
          continue;
        end
        if (network > worst_network) worst_network = network;
        if (network > bound) begin
          env.fail($sformatf("%s: error notice %0d mesh cycles after the request head, DECERR bound %0d",
                             txn.describe(), network, bound));
        end
      end
      env.note($sformatf("%0d requests to the cut-off tile: worst DECERR %0d mesh cycles NI to NI, bound %0d; %0d at the ports",
                         unreachable_sent.size(), worst_network, bound, worst_port));

      // Count one DECERR per request at its initiator, and no timeout anywhere
      env.read_counters(counts);
      env.print_counters(counts);
      for (int t = 0; t < NT; t++) begin
        if (counts[t][5] != decerrs[t]) env.fail($sformatf("tile %0d CNT_DECERR reads %0d, expected %0d", t, counts[t][5], decerrs[t]));
        if (counts[t][6] != 0) env.fail($sformatf("tile %0d CNT_SLVERR reads %0d, expected 0", t, counts[t][6]));
        if (counts[t][7] != 0) env.fail($sformatf("tile %0d CNT_TIMEOUT reads %0d, expected 0", t, counts[t][7]));
      end
    endtask

    // Reads and writes from one tile to an unreachable tile at random gaps
    task automatic unreachable_requests(int source, int target, int requests);
      unreachable_running++;
      for (int i = 0; i < requests; i++) begin
        axi_txn txn;
        env.wait_mesh($urandom_range(150, 350));
        txn = env.make_quick(source, target, AREA_DATA, i % 2 == 1, 4);
        txn.decerr_required = 1;
        unreachable_sent.push_back(txn);
        env.send(txn);
        if (!txn.unreachable) env.fail($sformatf("tile %0d is reachable from tile %0d in the model", target, source));
      end
      unreachable_running--;
    endtask

    // Cycles from a request head on its source's inject to its error notice on the source's eject, plus 2, or -1
    // The notice carries the request's return handle, which no other open use of the tag shares.
    function longint notice_after(axi_txn txn);
      lnc_pkg::msg_e msg = txn.write ? lnc_pkg::MSG_WRITE_REQ : lnc_pkg::MSG_READ_REQ;
      int nth = 0;
      int seen = 0;
      lnc_pkg::head_t request;
      longint sent = -1;

      // Find the head of this request among the heads from its source to its target
      foreach (unreachable_sent[i]) begin
        if (unreachable_sent[i] == txn) break;
        if (unreachable_sent[i].source == txn.source && unreachable_sent[i].write == txn.write) nth++;
      end
      for (int i = 0; i < head_probe::head[0][txn.source].size(); i++) begin
        lnc_pkg::head_t fields = lnc_pkg::head_t'(head_probe::head[0][txn.source][i]);
        if (fields.dst != tile_field(txn.target) || fields.msg != msg) continue;
        if (seen++ == nth) begin
          request = fields;
          sent = head_probe::cycle[0][txn.source][i];
          break;
        end
      end
      if (sent < 0) return -1;
      for (int i = 0; i < head_probe::head[1][txn.source].size(); i++) begin
        lnc_pkg::head_t fields = lnc_pkg::head_t'(head_probe::head[1][txn.source][i]);
        if (fields.ptype == lnc_pkg::PKT_NOTICE && fields.ret == request.ret && head_probe::cycle[1][txn.source][i] >= sent)
          return head_probe::cycle[1][txn.source][i] - sent + 2;
      end
      return -1;
    endfunction

    // More than 16 answers lost on one tag, then the tag completes new transactions
    // One read at a time keeps a single transaction open at the port, so each
    // read takes the lowest free tag, tag 0, which the test reads from the head
    // on inject. A read is lost by sending it toward a link that is cut on its
    // wires and not yet declared dead. NI_TIMEOUT is short, so tag 0 times out
    // and is taken again while the link lives, and one cut loses up to two
    // answers. The first slice takes 8 losses, which fill the tag's window, and
    // every later slice boundary frees one epoch for one more loss. The far
    // links are cut first, so the path up to every cut link is still live.
    localparam bit [31:0] LOSS_LINK_CFG = 32'h00FF_18FF;
    localparam int unsigned LOSS_TIMEOUT = 16;
    localparam int EPOCH_WINDOW = 8;
    localparam longint SLICE_CYCLES = longint'(1) << lnc_pkg::SLICE_W;

    axi_txn loss_reads[$];
    int     loss_head[$];
    int     loss_links[$];
    longint slice_origin;

    task automatic tag_losses();
      int source = tile_of(1, 1);
      int wanted = 17;
      int lost = 0;
      int timeouts = 0;
      int late = 0;
      int decerrs = 0;
      bit ok;
      bit [31:0] counts[NT][8];
      if (MESH_X != 4 || MESH_Y != 4) $fatal(1, "the tag loss test cuts the links of the 4 x 4 mesh");
      void'($value$plusargs("losses=%d", wanted));
      loss_links = '{8, 12, 4, 0, 9, 13, 5, 1, 10, 14, 6, 2, 11, 15, 7, 3, 4, 8, 5, 9, 6, 10, 7, 11, 6, 7, 5, 6, 5, 4};
      loss_reads.delete();
      loss_head.delete();
      fork
        begin
          wait (env.mesh.rst_n === 1'b1);
          slice_origin = tb_clock::mesh_cycle + 1;
        end
      join_none
      env.reset_all();
      env.cycle_limit = slice_origin + (wanted > EPOCH_WINDOW ? wanted - EPOCH_WINDOW + 3 : 3) * SLICE_CYCLES;
      short_route_all();
      env.write_all(REG_LINK_CFG, LOSS_LINK_CFG, "LINK_CFG");
      env.set_ni_timeout(LOSS_TIMEOUT);
      env.full_speed_ports();
      head_probe::clear();
      head_probe::enabled = 1;
      router_watch::clear();
      router_watch::enabled = 1;
      env.note($sformatf("%0d answers to lose on tag 0 of tile %0d, reads one at a time toward cut links, heartbeat timeout 255, NI_TIMEOUT %0d, slices from cycle %0d",
                         wanted, source, LOSS_TIMEOUT, slice_origin));

      // Fill the window of tag 0 in the first slice
      while (lost < EPOCH_WINDOW && lost < wanted) begin
        loss_window(source, EPOCH_WINDOW - lost, ok);
        if (!ok) return;
        lost = lost_on_tag(0);
      end
      env.note($sformatf("%0d answers lost on tag 0 in slice %0d", lost, slice_of(tb_clock::mesh_cycle)));
      if (lost >= EPOCH_WINDOW) lone_read(source, 0, "while the window of tag 0 is full");

      // Lose one more answer after every slice boundary
      while (lost < wanted) begin
        int earlier = lost;
        wait_boundary();
        while (lost == earlier) begin
          loss_window(source, 1, ok);
          if (!ok) return;
          lost = lost_on_tag(0);
        end
        env.note($sformatf("%0d answers lost on tag 0 by slice %0d", lost, slice_of(tb_clock::mesh_cycle)));
        lone_read(source, 0, "while the window of tag 0 is full again");
      end

      // Let the tag take a new epoch at the next boundary
      wait_boundary();
      env.set_ni_timeout(32'h1000);
      for (int i = 0; i < 3; i++) lone_read(source, 1, "after a new epoch entered the window of tag 0");
      env.wait_quiet("reads toward the cut links");

      // Sort every read by its answer and count the timeouts and late answers
      foreach (loss_reads[i]) begin
        bit [1:0] resp = loss_reads[i].got_resp.size() == 0 ? OKAY : loss_reads[i].got_resp[0];
        if (resp == DECERR) decerrs++;
        if (resp != SLVERR) continue;
        timeouts++;
        if (loss_answer(i) >= 0) late++;
      end
      lost = lost_on_tag(0);
      env.note($sformatf("%0d reads: %0d timed out, %0d answers came late, %0d lost on tag 0", loss_reads.size(),
                         timeouts, late, lost));
      if (lost < wanted) env.fail($sformatf("only %0d answers were lost on tag 0, the test needs %0d", lost, wanted));
      check_epochs();
      env.read_counters(counts);
      env.print_counters(counts);
      if (counts[source][7] != timeouts)
        env.fail($sformatf("tile %0d CNT_TIMEOUT reads %0d, expected %0d", source, counts[source][7], timeouts));
      if (counts[source][6] != timeouts)
        env.fail($sformatf("tile %0d CNT_SLVERR reads %0d, expected %0d", source, counts[source][6], timeouts));
      if (counts[source][5] != decerrs)
        env.fail($sformatf("tile %0d CNT_DECERR reads %0d, expected %0d", source, counts[source][5], decerrs));
      env.reg_check(source, REG_CNT_LATE, late, "CNT_LATE");

      // Check that all 64 tags take slow reads at once
      all_tags_open(source);
      head_probe::enabled = 0;
      router_watch::enabled = 0;
    endtask

    function int slice_of(longint cycle);
      return int'((cycle - slice_origin) / SLICE_CYCLES);
    endfunction

    // Wait until 200 cycles into the next slice
    task automatic wait_boundary();
      longint boundary = slice_origin + longint'(slice_of(tb_clock::mesh_cycle) + 1) * SLICE_CYCLES;
      env.note($sformatf("waiting for the slice boundary at cycle %0d", boundary));
      while (tb_clock::mesh_cycle < boundary + 200) env.wait_mesh(500);
    endtask

    // Cut the next link and read across it until its near end shows it dead
    // Stops early once the given number of reads on tag 0 have timed out without reaching their target.
    task automatic loss_window(int source, int wanted, output bit ok);
      int near;
      int far;
      int direction = -1;
      int first = loss_reads.size();
      int missed = 0;
      longint cut_at;
      ok = 0;
      if (loss_links.size() < 2) begin
        env.fail($sformatf("no link is left to cut, %0d answers lost on tag 0", lost_on_tag(0)));
        return;
      end
      near = loss_links.pop_front();
      far = loss_links.pop_front();
      for (int d = 0; d < 4; d++) if (env.model.neighbor_of(near, d) == far) direction = d;
      if (direction < 0 || env.model.switch_router(source, far) != far) begin
        env.fail($sformatf("the XY path from tile %0d to tile %0d is not live", source, far));
        return;
      end
      env.cut_link(near, direction);
      cut_at = tb_clock::mesh_cycle;
      if (env.model.switch_router(source, far) != near) begin
        env.fail($sformatf("link %0d-%0d is not the last hop from tile %0d to tile %0d", near, far, source, far));
        return;
      end
      while (router_watch::map_dead[near][direction] < 0 && missed < wanted) begin
        int index = loss_reads.size();
        loss_read(source, far);
        if (loss_head[index] >= 0 && loss_request(index).ret.tag == 0 && loss_reads[index].got_resp.size() != 0 &&
            loss_reads[index].got_resp[0] == SLVERR && loss_reads[index].land_count == 0)
          missed++;
      end
      while (router_watch::map_dead[near][direction] < 0 && tb_clock::mesh_cycle < cut_at + 2000) env.wait_mesh(10);
      env.wait_mesh(400);
      env.note($sformatf("link %0d-%0d cut at cycle %0d, dead at tile %0d from cycle %0d, %0d reads across it, %0d answers lost on tag 0 so far",
                         near, far, cut_at, near, router_watch::map_dead[near][direction], loss_reads.size() - first,
                         lost_on_tag(0)));
      ok = 1;
    endtask

    // One read toward a target, then a pause that lets the scan abandon a timed-out use
    task automatic loss_read(int source, int target);
      axi_txn txn = env.make_quick(source, target, AREA_PATTERN, 0, 1);
      int from = head_probe::head[0][source].size();
      txn.cut_hit = 1;
      loss_reads.push_back(txn);
      env.send(txn);
      env.wait_done(txn, env.scoreboard.ni_timeout + 2000, "read toward a cut link");
      loss_head.push_back(-1);
      for (int i = from; i < head_probe::head[0][source].size(); i++) begin
        lnc_pkg::head_t fields = lnc_pkg::head_t'(head_probe::head[0][source][i]);
        if (fields.dst == tile_field(target) && fields.msg == lnc_pkg::MSG_READ_REQ && fields.ptype == lnc_pkg::PKT_DATA) begin
          loss_head[loss_head.size()-1] = i;
          break;
        end
      end
      if (loss_head[loss_head.size()-1] < 0) env.fail($sformatf("%s: no request head on the inject port", txn.describe()));
      env.wait_mesh(76);
    endtask

    // A read alone at the port to the tile's own target, on tag 0 or on another tag
    task automatic lone_read(int source, bit on_tag0, string why);
      int index = loss_reads.size();
      int tag;
      loss_read(source, source);
      if (loss_head[index] < 0) return;
      tag = int'(loss_request(index).ret.tag);
      if (on_tag0 ? tag != 0 : tag == 0) begin
        env.fail($sformatf("%s alone at the port %s took tag %0d, expected %s", loss_reads[index].describe(), why, tag,
                           on_tag0 ? "tag 0" : "another tag than 0"));
      end else begin
        env.note($sformatf("a read alone at the port %s took tag %0d", why, tag));
      end
      if (on_tag0 && env.scoreboard.ni_timeout > LOSS_TIMEOUT && loss_reads[index].got_resp[0] != OKAY) begin
        env.fail($sformatf("%s on tag 0 %s: expected OKAY, seen %s", loss_reads[index].describe(), why,
                           resp_name(loss_reads[index].got_resp[0])));
      end
    endtask

    function lnc_pkg::head_t loss_request(int index);
      if (loss_head[index] < 0) return '0;
      return lnc_pkg::head_t'(head_probe::head[0][loss_reads[index].source][loss_head[index]]);
    endfunction

    // Cycle of the first answer to read i on its source's eject, or -1
    // An answer carries the read's return handle. It is looked for up to the
    // next read that took the same tag and epoch.
    function longint loss_answer(int index);
      int source = loss_reads[index].source;
      lnc_pkg::head_t request = loss_request(index);
      longint sent;
      longint reused = -1;
      if (loss_head[index] < 0) return -1;
      sent = head_probe::cycle[0][source][loss_head[index]];
      for (int j = index + 1; j < loss_reads.size() && reused < 0; j++) begin
        if (loss_head[j] >= 0 && loss_request(j).ret == request.ret) reused = head_probe::cycle[0][source][loss_head[j]];
      end
      for (int i = 0; i < head_probe::head[1][source].size(); i++) begin
        lnc_pkg::head_t fields = lnc_pkg::head_t'(head_probe::head[1][source][i]);
        longint at = head_probe::cycle[1][source][i];
        if (at <= sent || (reused >= 0 && at >= reused)) continue;
        if (fields.mclass == 1'b1 && fields.ret == request.ret) return at;
      end
      return -1;
    endfunction

    // Timed-out reads on one tag that never reached their target and got no answer
    function int lost_on_tag(int tag);
      int lost = 0;
      foreach (loss_reads[i]) begin
        if (loss_head[i] < 0 || int'(loss_request(i).ret.tag) != tag || loss_reads[i].got_resp.size() == 0) continue;
        if (loss_reads[i].got_resp[0] == SLVERR && loss_reads[i].land_count == 0 && loss_answer(i) < 0) lost++;
      end
      return lost;
    endfunction

    // Every use of tag 0 takes an epoch of its slice's window, and none that a lost answer still holds
    // A lost epoch e stays abandoned until the end of the slice whose window starts at e.
    function void check_epochs();
      foreach (loss_reads[i]) begin
        int slice;
        int epoch;
        int offset;
        if (loss_head[i] < 0 || loss_request(i).ret.tag != 0) continue;
        slice = slice_of(head_probe::cycle[0][loss_reads[i].source][loss_head[i]]);
        epoch = int'(loss_request(i).ret.epoch);
        offset = (epoch - slice + 32) % 16;
        if (offset >= EPOCH_WINDOW) begin
          env.fail($sformatf("%s on tag 0 in slice %0d took epoch %0d, outside the window %0d to %0d",
                             loss_reads[i].describe(), slice, epoch, slice % 16, (slice + EPOCH_WINDOW - 1) % 16));
        end
        for (int j = 0; j < i; j++) begin
          int lost_slice;
          int lost_epoch;
          int leaves;
          if (loss_head[j] < 0 || loss_request(j).ret.tag != 0 || loss_reads[j].got_resp.size() == 0) continue;
          if (loss_reads[j].got_resp[0] != SLVERR || loss_reads[j].land_count != 0 || loss_answer(j) >= 0) continue;
          lost_slice = slice_of(loss_reads[j].response_cycle);
          lost_epoch = int'(loss_request(j).ret.epoch);
          leaves = lost_slice + (lost_epoch - lost_slice + 32) % 16;
          if (epoch == lost_epoch && slice <= leaves) begin
            env.fail($sformatf("%s on tag 0 in slice %0d took epoch %0d, abandoned by the lost %s until the end of slice %0d",
                               loss_reads[i].describe(), slice, epoch, loss_reads[j].describe(), leaves));
          end
        end
      end
    endfunction

    // Slow reads to the tile's own target until 64 are open at the port
    task automatic all_tags_open(int source);
      int most = 0;
      longint start;
      env.slaves[source].latency_min = 150;
      env.slaves[source].latency_max = 250;
      for (int i = 0; i < 80; i++) begin
        axi_txn txn = env.make_quick(source, source, AREA_PATTERN, 0, 4);
        txn.id = 8'(i);
        env.send(txn);
      end
      start = tb_clock::mesh_cycle;
      while (most < PORT_TAGS && tb_clock::mesh_cycle - start < 4000) begin
        if (env.scoreboard.open_count[source] > most) most = env.scoreboard.open_count[source];
        env.wait_mesh(1);
      end
      env.note($sformatf("%0d reads open at once at tile %0d", most, source));
      if (most < PORT_TAGS) env.fail($sformatf("tile %0d never had %0d reads open at once, at most %0d", source, PORT_TAGS, most));
      env.wait_quiet("slow reads on every tag");
      env.slaves[source].latency_min = 0;
      env.slaves[source].latency_max = 0;
    endtask
  endclass

`include "tb_top_cut_tests.svh"
`include "tb_top_cfg_tests.svh"
`include "tb_top_reset_tests.svh"
`include "tb_top_count_tests.svh"

endpackage
