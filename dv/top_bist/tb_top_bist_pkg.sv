// Buffer test faults, pool model and acceptance tests

package tb_top_bist_pkg;
  import tb_top_pkg::*;
  import tb_top_agent_pkg::*;
  import tb_top_test_pkg::*;

  localparam int unsigned FLIT_W = lnc_pkg::FLIT_W_DEFAULT;
  localparam int unsigned NUM_VC = lnc_pkg::NUM_VC_DEFAULT;
  localparam int unsigned NUM_RVC = lnc_pkg::NUM_RVC_DEFAULT;
  localparam int unsigned VC_DEPTH = lnc_pkg::VC_DEPTH_DEFAULT;
  localparam int unsigned RVC_DEPTH = lnc_pkg::RVC_DEPTH_DEFAULT;
  localparam int unsigned PORTS = lnc_pkg::NUM_PORTS;
  localparam int unsigned NVC = lnc_pkg::NUM_CLASSES * (NUM_VC + NUM_RVC);
  localparam int unsigned SPARES = 2;
  localparam int unsigned WORD_W = lnc_ibuf_pkg::slot_word_w(FLIT_W);
  localparam int unsigned SIDE_W = 11;
  localparam int unsigned MACRO_BITS = 64;
  localparam int unsigned MACRO_WORDS = 64;
  localparam int unsigned SLICES = (WORD_W + MACRO_BITS - 1) / MACRO_BITS;

  // Tile whose input units the tail watch covers
  localparam int unsigned TAIL_TILE = 5;

  // Register fields
  localparam bit [11:0] CNT_CORRECTED_ADDR = 12'h108;
  localparam bit [11:0] CNT_POISONED_ADDR = 12'h10C;
  localparam int unsigned IRQ_LINK_DIED = 0;
  localparam int unsigned IRQ_PORT_FAILED = 1;
  localparam int unsigned IRQ_SLOT_RETIRED = 2;
  localparam bit [31:0] IRQ_POOL_EVENTS = 32'h7;

  // Cycles a slot test needs beyond its two retention waits, and the
  // interrupt path from the event to the register read
  localparam int unsigned TEST_OVERHEAD = 48;
  localparam int unsigned IRQ_SLACK = 200;

  typedef enum {
    STUCK_0,
    STUCK_1,
    SLOW_RISE,
    SLOW_FALL,
    COUPLING
  } fault_kind_e;

  typedef enum {
    SITE_RAM,
    SITE_SIDE
  } fault_site_e;

  function automatic bit local_port(int port);
    return port == int'(lnc_pkg::PORT_LOCAL);
  endfunction

  function automatic int unsigned pool_slots(int port);
    return lnc_ibuf_pkg::pool_slot_count(NUM_VC, NUM_RVC, VC_DEPTH, RVC_DEPTH, local_port(port));
  endfunction

  function automatic int unsigned nominal_depth(int port, int vc);
    return lnc_ibuf_pkg::vc_entries(lnc_pkg::VC_W'(vc), NUM_VC, NUM_RVC, VC_DEPTH, RVC_DEPTH, local_port(port));
  endfunction

  function automatic int unsigned nominal_entries(int port);
    return lnc_ibuf_pkg::pool_entries(NUM_VC, NUM_RVC, VC_DEPTH, RVC_DEPTH, local_port(port));
  endfunction

  function automatic int unsigned vcs_with_entries(int port);
    int unsigned count = 0;
    for (int v = 0; v < NVC; v++) if (nominal_depth(port, v) != 0) count++;
    return count;
  endfunction

  function automatic string port_name(int port);
    case (port)
      0: return "local";
      1: return "north";
      2: return "east";
      3: return "south";
      default: return "west";
    endcase
  endfunction

  // One faulty cell of one slot
  class slot_fault;
    int          tile;
    int          port;
    int          slot;
    fault_site_e site;
    int          bit_index;
    fault_kind_e kind;
    int          aggressor = -1;
    int          aggressor_bit = -1;
    longint      injected = -1;
    logic        last_value = 1'bx;
    logic        aggressor_last = 1'bx;
    int          flips = 0;

    function string describe();
      string text;
      text = $sformatf("tile %0d %s port slot %0d %s bit %0d %s", tile, port_name(port), slot,
                       site == SITE_RAM ? "word" : "sideband", bit_index, kind.name());
      if (kind == COUPLING) text = {text, $sformatf(" from slot %0d bit %0d", aggressor, aggressor_bit)};
      return text;
    endfunction

    // Value the cell holds after this cycle's writes
    // A transition fault keeps the old value when a write would move the
    // cell in the failing direction. A coupling victim flips whenever the
    // aggressor bit rises.
    function logic next_value(logic current, logic aggressor_value);
      logic value = current;
      case (kind)
        STUCK_0: value = 1'b0;
        STUCK_1: value = 1'b1;
        SLOW_RISE: if (last_value === 1'b0 && current === 1'b1) value = 1'b0;
        SLOW_FALL: if (last_value === 1'b1 && current === 1'b0) value = 1'b1;
        COUPLING: begin
          if (aggressor_last === 1'b0 && aggressor_value === 1'b1) begin
            value = current === 1'b1 ? 1'b0 : 1'b1;
            flips++;
          end
          aggressor_last = aggressor_value;
        end
        default: ;
      endcase
      last_value = value;
      return value;
    endfunction
  endclass

  // Faults in force, read by the injectors of the testbench top
  class fault_table;
    static slot_fault ram[NT][PORTS][$];
    static slot_fault side[NT][PORTS][$];
    static int        ram_count[NT][PORTS];
    static int        side_count[NT][PORTS];
    static slot_fault all[$];

    static function void add(slot_fault fault);
      fault.injected = tb_clock::mesh_cycle;
      if (fault.site == SITE_RAM) begin
        ram[fault.tile][fault.port].push_back(fault);
        ram_count[fault.tile][fault.port]++;
      end else begin
        side[fault.tile][fault.port].push_back(fault);
        side_count[fault.tile][fault.port]++;
      end
      all.push_back(fault);
    endfunction

    static function bit slot_faulty(int tile, int port, int slot);
      foreach (all[i]) if (all[i].tile == tile && all[i].port == port && all[i].slot == slot) return 1;
      return 0;
    endfunction

    static function int faulty_slots(int tile, int port);
      bit seen[int];
      foreach (all[i]) if (all[i].tile == tile && all[i].port == port) seen[all[i].slot] = 1;
      return seen.num();
    endfunction
  endclass

  // Tail flits seen waiting at the front of a VC of TAIL_TILE
  class tail_watch;
    static bit armed = 0;
    static bit found = 0;
    static int port;
    static int vc;
    static int slot;

    static function void seen(int at_port, int at_vc, int at_slot);
      if (!armed || found) return;
      found = 1;
      port = at_port;
      vc = at_vc;
      slot = at_slot;
    endfunction
  endclass

  // Pool events at the router ports, by mesh cycle
  class pool_log;
    static longint retired[NT][PORTS][$];
    static longint failed[NT][PORTS];
    static bit     started = 0;

    static function void clear();
      foreach (failed[t, p]) begin
        failed[t][p] = -1;
        retired[t][p].delete();
      end
      started = 1;
    endfunction

    static function void slot_retired(int tile, int port);
      if (started) retired[tile][port].push_back(tb_clock::mesh_cycle);
    endfunction

    static function void port_failed(int tile, int port);
      if (started && failed[tile][port] < 0) failed[tile][port] = tb_clock::mesh_cycle;
    endfunction
  endclass

  // Every test of the buffer test acceptance
  class bist_tests;
    top_env      env;
    string       name;
    int unsigned period = 1024;
    int unsigned retention = 16;
    string       sites = "both";
    int unsigned fault_count = 6;
    longint      run_cycles = 0;

    // Traffic in the background
    bit          traffic_on;
    int          traffic_running;

    // Pool events seen through the interrupt
    int          retired_seen[NT][PORTS];
    longint      retire_cycles[NT][PORTS][$];
    bit          failed_seen[NT][PORTS];
    longint      failed_cycle[NT][PORTS];
    bit [31:0]   status_seen[NT];
    longint      link_died_cycle[NT];
    longint      bist_on_cycle;

    function new(top_env env);
      this.env = env;
      this.name = env.name;
      void'($value$plusargs("period=%d", period));
      void'($value$plusargs("retention=%d", retention));
      void'($value$plusargs("sites=%s", sites));
      void'($value$plusargs("faults=%d", fault_count));
      void'($value$plusargs("cycles=%d", run_cycles));
      foreach (failed_cycle[t, p]) failed_cycle[t][p] = -1;
      foreach (link_died_cycle[t]) link_died_cycle[t] = -1;
    endfunction

    function void fail(string text);
      env.fail(text);
    endfunction

    function void note(string text);
      env.note(text);
    endfunction

    // Sweep of one pool: an ascending and a descending pass, one slot per period
    function longint sweep_cycles(int port);
      int unsigned test_cycles = 2 * retention + TEST_OVERHEAD;
      int unsigned step = period > test_cycles ? period : test_cycles;
      return 2 * longint'(pool_slots(port)) * step;
    endfunction

    // Latest cycle for a fault injected at cycle from to be reported
    function longint detect_deadline(int port, longint from);
      return from + sweep_cycles(port) + longint'(period) + IRQ_SLACK;
    endfunction

    task automatic run();
      env.start();
      env.cycle_limit = 2_000_000;
      note($sformatf("BIST_PERIOD %0d, BIST_RETENTION %0d, mesh pool %0d slots, local pool %0d slots, sweep %0d cycles",
                     period, retention, pool_slots(1), pool_slots(0), sweep_cycles(1)));
      case (name)
        "bist_detect": detect();
        "bist_spares": spares();
        "bist_port_fail": port_fail(0);
        "bist_local_fail": port_fail(1);
        "bist_coupling": coupling();
        "bist_tail": tail();
        "bist_acceptance": acceptance();
        "bist_off": traffic_only();
        default: $fatal(1, "unknown test %s", name);
      endcase
      env.finish();
    endtask

    // Register access
    task automatic reg_read(int t, bit [11:0] addr, output bit [31:0] data);
      bit slverr;
      env.reg_access(t, 0, addr, 0, data, slverr);
      if (slverr) fail($sformatf("tile %0d APB read of %h: PSLVERR", t, addr));
    endtask

    task automatic all_tiles_write(bit [11:0] addr, bit [31:0] data, string what);
      fork
        begin
          for (int t = 0; t < NT; t++) begin
            fork
              automatic int tile = t;
              begin
                env.reg_write(tile, addr, data);
                env.reg_check(tile, addr, data, what);
              end
            join_none
          end
          wait fork;
        end
      join
    endtask

    task automatic set_bist(bit enable);
      bit [31:0] value = {enable, 7'd0, 8'(retention), 16'(period)};
      all_tiles_write(REG_BIST_CFG, value, "BIST_CFG");
      if (enable) bist_on_cycle = tb_clock::mesh_cycle;
      note($sformatf("BIST_CFG %h in every tile", value));
    endtask

    // Let the slot test in progress end after BIST_ENABLE is cleared
    task automatic bist_off_and_settle();
      set_bist(0);
      env.wait_mesh(2 * (period + 2 * retention + TEST_OVERHEAD) + IRQ_SLACK);
    endtask

    // Start every tile's pool event watch
    task automatic watch_pools();
      all_tiles_write(REG_INT_ENABLE, IRQ_POOL_EVENTS, "INT_ENABLE");
      for (int t = 0; t < NT; t++) begin
        fork
          automatic int tile = t;
          irq_monitor(tile);
        join_none
      end
    endtask

    task automatic irq_monitor(int t);
      forever begin
        bit [31:0] status;
        bit [31:0] slot_status;
        wait (env.vifs[t].irq === 1'b1);
        reg_read(t, REG_INT_STATUS, status);
        if (status != 0) env.reg_write(t, REG_INT_STATUS, status);
        status_seen[t] |= status;
        if (status[IRQ_LINK_DIED] && link_died_cycle[t] < 0) begin
          link_died_cycle[t] = tb_clock::mesh_cycle;
          note($sformatf("tile %0d LINK_DIED interrupt", t));
        end
        if (status[IRQ_SLOT_RETIRED] || status[IRQ_PORT_FAILED]) begin
          for (int p = 0; p < PORTS; p++) begin
            int retired;
            reg_read(t, REG_SLOT_STATUS + 12'(4 * p), slot_status);
            retired = int'(slot_status[15:8]);
            while (retired_seen[t][p] < retired) begin
              retired_seen[t][p]++;
              retire_cycles[t][p].push_back(tb_clock::mesh_cycle);
            end
            if (retired != retired_seen[t][p]) begin
              fail($sformatf("tile %0d %s port RETIRED fell from %0d to %0d", t, port_name(p), retired_seen[t][p],
                             retired));
            end
            if (slot_status[31] && !failed_seen[t][p]) begin
              failed_seen[t][p] = 1;
              failed_cycle[t][p] = tb_clock::mesh_cycle;
              note($sformatf("tile %0d %s port PORT_FAILED after %0d retirements", t, port_name(p), retired));
            end
          end
          note($sformatf("tile %0d pool interrupt, INT_STATUS %h", t, status));
        end
        env.wait_tile(t, 8);
      end
    endtask

    // Background traffic from every tile until stopped
    task automatic traffic_start(bit with_errors = 0);
      traffic_on = 1;
      for (int t = 0; t < NT; t++) begin
        fork
          automatic int source = t;
          traffic_loop(source, with_errors);
        join_none
      end
      note("background traffic started");
    endtask

    task automatic traffic_loop(int source, bit with_errors);
      traffic_running++;
      env.generators_running++;
      while (traffic_on) begin
        while (traffic_on && env.scoreboard.in_flight[source] >= top_config::window) @(posedge env.vifs[source].clk);
        if (!traffic_on) break;
        if ($urandom_range(0, 3) == 0) env.wait_tile(source, $urandom_range(1, 40));
        env.send(env.random_request(source, with_errors));
      end
      env.generators_running--;
      traffic_running--;
    endtask

    task automatic traffic_stop(string what);
      traffic_on = 0;
      while (traffic_running != 0) env.wait_mesh(16);
      env.wait_quiet(what);
    endtask

    // Fault construction
    function slot_fault make_fault(int tile, int port, int slot, fault_site_e site, fault_kind_e kind);
      slot_fault fault = new();
      fault.tile = tile;
      fault.port = port;
      fault.slot = slot;
      fault.site = site;
      fault.kind = kind;
      fault.bit_index = site == SITE_RAM ? $urandom_range(0, WORD_W - 1) : $urandom_range(0, SIDE_W - 1);
      return fault;
    endfunction

    function fault_site_e pick_site();
      if (sites == "ram") return SITE_RAM;
      if (sites == "side") return SITE_SIDE;
      return chance(50) ? SITE_RAM : SITE_SIDE;
    endfunction

    function fault_kind_e pick_kind();
      case ($urandom_range(0, 3))
        0: return STUCK_0;
        1: return STUCK_1;
        2: return SLOW_RISE;
        default: return SLOW_FALL;
      endcase
    endfunction

    function int free_slot(int tile, int port);
      int slot;
      repeat (1000) begin
        slot = $urandom_range(0, pool_slots(port) - 1);
        if (!fault_table::slot_faulty(tile, port, slot)) return slot;
      end
      return -1;
    endfunction

    function slot_fault inject_random(int tile, int port);
      int slot = free_slot(tile, port);
      slot_fault fault;
      if (slot < 0) $fatal(1, "no fault-free slot left in tile %0d port %0d", tile, port);
      fault = make_fault(tile, port, slot, pick_site(), pick_kind());
      fault_table::add(fault);
      note($sformatf("fault placed: %s", fault.describe()));
      return fault;
    endfunction

    // Distinct random input ports, none at the mesh edge, where a port carries no traffic
    function void pick_ports(int count, ref int tiles[$], ref int ports[$]);
      bit used[int];
      tiles.delete();
      ports.delete();
      while (tiles.size() < count) begin
        int tile = $urandom_range(0, NT - 1);
        int port = $urandom_range(0, PORTS - 1);
        if (used.exists(tile * PORTS + port) || !port_has_neighbor(tile, port)) continue;
        used[tile*PORTS+port] = 1;
        tiles.push_back(tile);
        ports.push_back(port);
      end
    endfunction

    function bit port_has_neighbor(int tile, int port);
      if (local_port(port)) return 1;
      return env.model.link_live(tile, port - 1);
    endfunction

    // Wait until every listed pool has retired its expected count or the deadline passes
    task automatic wait_retired(int tiles[$], int ports[$], int expected[$], longint deadline, string what);
      bit done = 0;
      while (!done && tb_clock::mesh_cycle <= deadline) begin
        env.wait_mesh(64);
        done = 1;
        foreach (tiles[i]) if (retired_seen[tiles[i]][ports[i]] < expected[i]) done = 0;
      end
      foreach (tiles[i]) begin
        bit [31:0] slot_status;
        int t = tiles[i];
        int p = ports[i];
        reg_read(t, REG_SLOT_STATUS + 12'(4 * p), slot_status);
        if (int'(slot_status[15:8]) != expected[i] || retired_seen[t][p] != expected[i]) begin
          fail($sformatf("%s: tile %0d %s port RETIRED %0d (interrupt count %0d) at cycle %0d, expected %0d by cycle %0d",
                         what, t, port_name(p), slot_status[15:8], retired_seen[t][p], tb_clock::mesh_cycle,
                         expected[i], deadline));
        end
      end
      if (done) note($sformatf("%s: every expected retirement seen", what));
    endtask

    // Retirement times against the sweep
    // The router's retirement pulse gives the cycle, the interrupt the check
    function void report_latency(int tile, int port, longint injected, int first, int count);
      for (int k = first; k < first + count && k < retire_cycles[tile][port].size(); k++) begin
        longint latency = retire_cycles[tile][port][k] - injected;
        longint pulse = k < pool_log::retired[tile][port].size() ? pool_log::retired[tile][port][k] - injected : -1;
        note($sformatf("tile %0d %s port retirement %0d: pulse %0d and interrupt %0d cycles after the fault, sweep %0d",
                       tile, port_name(port), k + 1, pulse, latency, sweep_cycles(port)));
        if (retire_cycles[tile][port][k] > detect_deadline(port, injected)) begin
          fail($sformatf("tile %0d %s port retirement %0d came %0d cycles after the fault, bound %0d", tile,
                         port_name(port), k + 1, latency, detect_deadline(port, injected) - injected));
        end
      end
    endfunction

    // Pool registers of one port against the count of faulty slots
    task automatic check_pool(int t, int p, int retired, bit settled);
      bit [31:0] slot_status;
      int depth_sum = 0;
      int expected_sum;
      int borrowed;
      int lost = retired > SPARES ? retired - SPARES : 0;
      reg_read(t, REG_SLOT_STATUS + 12'(4 * p), slot_status);
      if (int'(slot_status[15:8]) != retired) begin
        fail($sformatf("tile %0d %s port RETIRED %0d, expected %0d", t, port_name(p), slot_status[15:8], retired));
      end
      if (slot_status[31] && retired <= int'(pool_slots(p) - vcs_with_entries(p))) begin
        fail($sformatf("tile %0d %s port PORT_FAILED after %0d retirements", t, port_name(p), retired));
      end
      if (settled && int'(slot_status[2:0]) != (retired >= SPARES ? 0 : SPARES - retired)) begin
        fail($sformatf("tile %0d %s port SPARES_FREE %0d with BIST idle, expected %0d", t, port_name(p),
                       slot_status[2:0], retired >= SPARES ? 0 : SPARES - retired));
      end
      for (int n = 0; n < 3; n++) begin
        bit [31:0] depths;
        reg_read(t, REG_VC_DEPTH + 12'(16 * p + 4 * n), depths);
        for (int k = 0; k < 4; k++) begin
          int vc = 4 * n + k;
          int depth = int'(depths[8*k+:5]);
          if (vc >= NVC) begin
            if (depth != 0) fail($sformatf("tile %0d %s port VC %0d reads depth %0d", t, port_name(p), vc, depth));
            continue;
          end
          depth_sum += depth;
          if (nominal_depth(p, vc) != 0 && depth == 0 && !slot_status[31]) begin
            fail($sformatf("tile %0d %s port VC %0d has no entry left", t, port_name(p), vc));
          end
          if (depth > int'(nominal_depth(p, vc))) begin
            fail($sformatf("tile %0d %s port VC %0d depth %0d above %0d", t, port_name(p), vc, depth,
                           nominal_depth(p, vc)));
          end
        end
      end
      // A running test keeps two slots out, and each one beyond the free spares
      // borrows an entry until the test ends
      expected_sum = int'(nominal_entries(p)) - lost;
      borrowed = retired < 2 ? retired : 2;
      if (depth_sum > expected_sum || depth_sum < expected_sum - (settled ? 0 : borrowed)) begin
        fail($sformatf("tile %0d %s port VC depths add up to %0d after %0d retirements, expected %0d%s", t,
                       port_name(p), depth_sum, retired, expected_sum,
                       settled ? "" : $sformatf(" or up to %0d less", borrowed)));
      end else begin
        note($sformatf("tile %0d %s port: RETIRED %0d, SPARES_FREE %0d, VC depths add up to %0d", t, port_name(p),
                       slot_status[15:8], slot_status[2:0], depth_sum));
      end
    endtask

    // Every port not listed must be untouched
    task automatic check_untouched(int tiles[$], int ports[$]);
      for (int t = 0; t < NT; t++) begin
        for (int p = 0; p < PORTS; p++) begin
          bit listed = 0;
          foreach (tiles[i]) if (tiles[i] == t && ports[i] == p) listed = 1;
          if (!listed && retired_seen[t][p] != 0) begin
            fail($sformatf("tile %0d %s port retired %0d fault-free slots", t, port_name(p), retired_seen[t][p]));
          end
        end
      end
    endtask

    // Clear CNT_CORRECTED and CNT_POISONED in every tile
    task automatic clear_counters();
      for (int t = 0; t < NT; t++) env.reg_write(t, REG_CNT_CLEAR, 32'h0000_000C);
    endtask

    // Corrected and poisoned counts of every tile
    task automatic slot_counters(output longint corrected, output longint poisoned);
      corrected = 0;
      poisoned = 0;
      for (int t = 0; t < NT; t++) begin
        bit [31:0] value;
        reg_read(t, CNT_CORRECTED_ADDR, value);
        corrected += value;
        reg_read(t, CNT_POISONED_ADDR, value);
        poisoned += value;
      end
    endtask

    task automatic start_run();
      env.reset_all();
      pool_log::clear();
      env.randomize_ports();
      watch_pools();
      set_bist(1);
    endtask

    // Faults in random slots of random ports under traffic, one per port
    task automatic detect();
      int tiles[$];
      int ports[$];
      int expected[$];
      longint injected;
      longint deadline = 0;
      longint corrected;
      longint poisoned;
      start_run();
      traffic_start();
      env.wait_mesh($urandom_range(100, period));
      pick_ports(fault_count, tiles, ports);
      injected = tb_clock::mesh_cycle;
      foreach (tiles[i]) begin
        void'(inject_random(tiles[i], ports[i]));
        expected.push_back(1);
        if (detect_deadline(ports[i], injected) > deadline) deadline = detect_deadline(ports[i], injected);
      end
      wait_retired(tiles, ports, expected, deadline, "one fault per port");
      foreach (tiles[i]) report_latency(tiles[i], ports[i], injected, 0, 1);
      check_interrupts(tiles);

      // Check that retired slots no longer reach the datapath
      clear_counters();
      env.wait_mesh(4000);
      slot_counters(corrected, poisoned);
      note($sformatf("after the retirements: %0d corrected and %0d poisoned reads", corrected, poisoned));
      if (sites == "ram" && corrected != 0) fail($sformatf("%0d corrected reads after every faulty slot was retired", corrected));
      if (poisoned != 0) fail($sformatf("%0d poisoned flits from single-bit faults", poisoned));
      traffic_stop("traffic");
      bist_off_and_settle();
      foreach (tiles[i]) check_pool(tiles[i], ports[i], 1, 1);
      check_untouched(tiles, ports);
    endtask

    // The faulty ports must have raised SLOT_RETIRED
    function void check_interrupts(int tiles[$]);
      foreach (tiles[i]) begin
        if (!status_seen[tiles[i]][IRQ_SLOT_RETIRED]) begin
          fail($sformatf("tile %0d never showed SLOT_RETIRED in INT_STATUS", tiles[i]));
        end
      end
    endfunction

    // Faults in one pool until its spares are gone and VCs lose entries
    task automatic spares();
      int tiles[$];
      int ports[$];
      int expected[$];
      int rounds[$] = '{SPARES, 2};
      int total = 0;
      start_run();
      traffic_start();
      pick_ports(1, tiles, ports);
      foreach (rounds[r]) begin
        longint injected = tb_clock::mesh_cycle;
        for (int k = 0; k < rounds[r]; k++) void'(inject_random(tiles[0], ports[0]));
        total += rounds[r];
        expected = '{total};
        wait_retired(tiles, ports, expected, detect_deadline(ports[0], injected),
                     $sformatf("round %0d, %0d faulty slots", r, total));
        report_latency(tiles[0], ports[0], injected, total - rounds[r], rounds[r]);
        check_pool(tiles[0], ports[0], total, 0);
        env.wait_mesh(2000);
      end
      traffic_stop("traffic over the shrunk pool");
      bist_off_and_settle();
      check_pool(tiles[0], ports[0], total, 1);
      check_untouched(tiles, ports);
    endtask

    // Faults in every slot of one pool until the port fails
    task automatic port_fail(bit local_pool);
      int tile;
      int port;
      int neighbor = -1;
      longint injected;
      longint deadline;
      bit [31:0] fault_map;
      start_run();
      traffic_start();
      if (local_pool) begin
        tile = $urandom_range(0, NT - 1);
        port = 0;
      end else begin
        do begin
          tile = $urandom_range(0, NT - 1);
          port = $urandom_range(1, PORTS - 1);
        end while (!port_has_neighbor(tile, port));
        neighbor = neighbor_of(tile, port - 1);
      end
      env.wait_mesh($urandom_range(100, period));
      injected = tb_clock::mesh_cycle;
      for (int s = 0; s < int'(pool_slots(port)); s++) begin
        slot_fault fault = make_fault(tile, port, s, pick_site(), pick_kind());
        fault_table::add(fault);
      end
      note($sformatf("every slot of tile %0d %s port faulty", tile, port_name(port)));
      deadline = detect_deadline(port, injected);
      while (!failed_seen[tile][port] && tb_clock::mesh_cycle <= deadline) env.wait_mesh(64);
      if (!failed_seen[tile][port]) begin
        bit [31:0] slot_status;
        reg_read(tile, REG_SLOT_STATUS + 12'(4 * port), slot_status);
        fail($sformatf("tile %0d %s port not failed %0d cycles after every slot went bad: SLOT_STATUS %h", tile,
                       port_name(port), deadline - injected, slot_status));
        traffic_stop("traffic");
        return;
      end
      note($sformatf("tile %0d %s port failed %0d cycles after the faults, %0d retirements", tile, port_name(port),
                     failed_cycle[tile][port] - injected, retired_seen[tile][port]));
      if (!status_seen[tile][IRQ_PORT_FAILED]) fail($sformatf("tile %0d PORT_FAILED interrupt missing", tile));

      // Let the cut packets end, then check the fault map
      if (local_pool) cut_tile(tile, pool_log::failed[tile][port] >= 0 ? pool_log::failed[tile][port] : failed_cycle[tile][port]);
      else cut_link(tile, neighbor);
      env.wait_mesh(2000);
      reg_read(tile, REG_FAULT_MAP, fault_map);
      if (local_pool) begin
        if (fault_map[23:20] != 4'hF) fail($sformatf("tile %0d FAULT_MAP %h, all four links must be dead", tile, fault_map));
      end else begin
        bit [31:0] neighbor_map;
        int back = (port - 1 + 2) % 4;
        if (!fault_map[20+port-1]) fail($sformatf("tile %0d FAULT_MAP %h, the %s link must be dead", tile, fault_map, port_name(port)));
        if (link_died_cycle[tile] < 0) fail($sformatf("tile %0d LINK_DIED interrupt missing", tile));
        reg_read(neighbor, REG_FAULT_MAP, neighbor_map);
        if (!neighbor_map[20+back]) fail($sformatf("tile %0d FAULT_MAP %h, the link toward tile %0d must be dead", neighbor, neighbor_map, tile));
      end

      // Run traffic over the changed mesh
      if (local_pool) directed_to_dead(tile);
      env.wait_mesh(run_cycles != 0 ? run_cycles : 6000);
      traffic_stop("traffic after the port failure");
    endtask

    function int neighbor_of(int tile, int direction);
      int x = tile_x(tile);
      int y = tile_y(tile);
      case (direction)
        0: y--;
        1: x++;
        2: y++;
        default: x--;
      endcase
      return tile_of(x, y);
    endfunction

    // XY route from source to target passes between tiles a and b
    function bit route_crosses(int source, int target, int a, int b);
      int x = tile_x(source);
      int y = tile_y(source);
      int here = source;
      while (here != target) begin
        int next;
        if (x != tile_x(target)) x += tile_x(target) > x ? 1 : -1;
        else y += tile_y(target) > y ? 1 : -1;
        next = tile_of(x, y);
        if ((here == a && next == b) || (here == b && next == a)) return 1;
        here = next;
      end
      return 0;
    endfunction

    // Transactions cut by the death of a link may end with SLVERR
    function void cut_link(int a, int b);
      int marked = 0;
      foreach (env.scoreboard.by_key[key]) begin
        axi_txn txn = env.scoreboard.by_key[key];
        if (txn.done || txn.abandoned || txn.target < 0) continue;
        if (route_crosses(txn.source, txn.target, a, b) || route_crosses(txn.target, txn.source, a, b)) begin
          txn.reset_hit = 1;
          marked++;
        end
      end
      note($sformatf("link between tiles %0d and %0d died, %0d transactions on it may end with SLVERR", a, b, marked));
    endfunction

    // A tile cut off by its local pool answers its own new requests with DECERR
    // Requests accepted from shortly before the failure on, and those still
    // queued, may meet the dead tile before or after its NI learns of it, so
    // they may end with DECERR or SLVERR.
    function void cut_tile(int tile, longint failed);
      int late = 0;
      env.scoreboard.mark_reset_hit(tile, -1);
      env.scoreboard.mark_reset_hit(-1, tile);
      foreach (env.scoreboard.by_key[key]) begin
        axi_txn txn = env.scoreboard.by_key[key];
        if (txn.done || txn.abandoned) continue;
        if (txn.source != tile && txn.target != tile) continue;
        if (txn.accept_cycle >= failed - 50) begin
          expect_decerr(txn);
          late++;
        end
      end
      for (int t = 0; t < NT; t++) begin
        axi_txn queued[$];
        queued = {env.masters[t].aw_queue, env.masters[t].ar_queue};
        if (env.masters[t].aw_current != null) queued.push_back(env.masters[t].aw_current);
        if (env.masters[t].ar_current != null) queued.push_back(env.masters[t].ar_current);
        foreach (queued[i]) begin
          if (queued[i].source != tile && queued[i].target != tile) continue;
          expect_decerr(queued[i]);
          late++;
        end
      end
      env.model.tile_dead[tile] = 1;
      note($sformatf("tile %0d cut off at cycle %0d, transactions in flight may end with SLVERR, %0d late ones with DECERR",
                     tile, failed, late));
    endfunction

    function void expect_decerr(axi_txn txn);
      foreach (txn.expected_resp[k]) txn.expected_resp[k] = DECERR;
      foreach (txn.expected_mask[k]) txn.expected_mask[k] = '0;
      txn.expect_land = 0;
      txn.reset_hit = 1;
    endfunction

    // Requests toward a cut-off tile end with DECERR
    task automatic directed_to_dead(int tile);
      for (int t = 0; t < NT; t++) begin
        axi_txn txn;
        if (t == tile) continue;
        txn = env.make(t, tile, AREA_DATA, chance(50));
        env.send(txn);
        txn.expect_land = 0;
        foreach (txn.expected_resp[k]) txn.expected_resp[k] = DECERR;
        foreach (txn.expected_mask[k]) txn.expected_mask[k] = '0;
      end
      note($sformatf("one request from every other tile toward tile %0d, DECERR expected", tile));
    endtask

    // Coupling fault from a slot to the slot above it
    // Without traffic the only writes to the aggressor come from its own
    // slot tests. The ascending pass tests the victim after the aggressor and
    // takes the flipped bit as the slot's content, so only the descending
    // pass, which re-reads the victim after the aggressor's test, sees it.
    task automatic coupling();
      int tile = $urandom_range(0, NT - 1);
      int port = $urandom_range(0, PORTS - 1);
      int slots = pool_slots(port);
      int aggressor = $urandom_range(0, slots - 8);
      int victim_bit = $urandom_range(0, WORD_W - 1);
      int slice = victim_bit / MACRO_BITS;
      int last_in_slice = (slice + 1) * MACRO_BITS > WORD_W ? WORD_W - 1 : (slice + 1) * MACRO_BITS - 1;
      slot_fault fault;
      longint start;
      longint earliest;
      longint latest;
      longint seen;
      env.reset_all();
      pool_log::clear();
      watch_pools();
      fault = make_fault(tile, port, aggressor + 1, SITE_RAM, COUPLING);
      fault.bit_index = victim_bit;
      fault.aggressor = aggressor;
      fault.aggressor_bit = $urandom_range(slice * MACRO_BITS, last_in_slice);
      fault_table::add(fault);
      note($sformatf("fault placed: %s", fault.describe()));
      set_bist(1);
      start = bist_on_cycle;

      // Descending test of the aggressor, counted from the first ascending test at slot 0
      earliest = start + longint'(2 * slots - 3 - aggressor) * period;
      latest = start + longint'(2 * slots - aggressor + 1) * period + IRQ_SLACK;
      note($sformatf("ascending pass passes slots %0d and %0d near cycle %0d, descending pass near cycle %0d",
                     aggressor, aggressor + 1, start + longint'(aggressor + 1) * period, earliest + period));
      while (retired_seen[tile][port] == 0 && tb_clock::mesh_cycle <= latest) env.wait_mesh(64);
      if (retired_seen[tile][port] == 0) begin
        fail($sformatf("coupling fault %s not found by cycle %0d (%0d victim flips)", fault.describe(), latest,
                       fault.flips));
        return;
      end
      seen = retire_cycles[tile][port][0];
      note($sformatf("coupling fault found at cycle %0d after %0d victim flips, %0d slots retired", seen,
                     fault.flips, retired_seen[tile][port]));
      if (seen < earliest) begin
        fail($sformatf("coupling fault found at cycle %0d, before the descending pass reached slot %0d (cycle %0d)",
                       seen, aggressor, earliest));
      end
      if (fault.flips == 0) fail("the aggressor bit never rose, the fault was not exercised");
      env.wait_mesh(2 * period);
      if (retired_seen[tile][port] > 2) fail($sformatf("%0d slots retired for one coupled pair", retired_seen[tile][port]));
      bist_off_and_settle();
      check_untouched({tile}, {port});
    endtask

    // A slot goes bad while it holds a tail flit that waits at the front of its VC
    task automatic tail();
      int tiles[$];
      int ports[$];
      int expected[$];
      slot_fault fault;
      longint deadline;
      start_run();
      env.slaves[TAIL_TILE].latency_min = 60;
      env.slaves[TAIL_TILE].latency_max = 200;
      env.slaves[TAIL_TILE].awready_percent = 20;
      env.slaves[TAIL_TILE].wready_percent = 20;
      env.slaves[TAIL_TILE].arready_percent = 20;
      traffic_start();
      tail_watch::armed = 1;
      deadline = tb_clock::mesh_cycle + 40_000;
      while (!tail_watch::found && tb_clock::mesh_cycle < deadline) env.wait_mesh(4);
      if (!tail_watch::found) begin
        fail("no tail flit waited at the front of a VC of the watched tile");
        traffic_stop("traffic");
        return;
      end
      fault = make_fault(TAIL_TILE, tail_watch::port, tail_watch::slot, pick_site(), chance(50) ? STUCK_0 : STUCK_1);
      fault_table::add(fault);
      note($sformatf("tail flit waits in slot %0d of VC %0d, fault placed: %s", tail_watch::slot, tail_watch::vc,
                     fault.describe()));
      tiles = '{TAIL_TILE};
      ports = '{tail_watch::port};
      expected = '{1};
      wait_retired(tiles, ports, expected, detect_deadline(tail_watch::port, fault.injected), "tail slot");
      report_latency(TAIL_TILE, tail_watch::port, fault.injected, 0, 1);
      env.wait_mesh(1000);
      traffic_stop("traffic");
      bist_off_and_settle();
      check_pool(TAIL_TILE, tail_watch::port, 1, 1);
      check_untouched(tiles, ports);
    endtask

    // Traffic with the buffer test off, the reference for the other tests
    task automatic traffic_only();
      env.reset_all();
      pool_log::clear();
      env.randomize_ports();
      watch_pools();
      traffic_start();
      env.wait_mesh(run_cycles != 0 ? run_cycles : 4000);
      traffic_stop("traffic");
      check_untouched({}, {});
    endtask

    // All phases of use case 2 in one run
    task automatic acceptance();
      int tiles[$];
      int ports[$];
      int expected[$];
      longint injected;
      longint deadline = 0;
      int spare_tile;
      int spare_port;
      start_run();
      traffic_start();

      // One fault per port
      pick_ports(fault_count, tiles, ports);
      injected = tb_clock::mesh_cycle;
      foreach (tiles[i]) begin
        void'(inject_random(tiles[i], ports[i]));
        expected.push_back(1);
        if (detect_deadline(ports[i], injected) > deadline) deadline = detect_deadline(ports[i], injected);
      end
      wait_retired(tiles, ports, expected, deadline, "phase 1, one fault per port");
      foreach (tiles[i]) report_latency(tiles[i], ports[i], injected, 0, 1);

      // Three more faults in the first port, past its spares
      spare_tile = tiles[0];
      spare_port = ports[0];
      injected = tb_clock::mesh_cycle;
      repeat (3) void'(inject_random(spare_tile, spare_port));
      expected[0] = 4;
      wait_retired(tiles, ports, expected, detect_deadline(spare_port, injected), "phase 2, spares exhausted");
      report_latency(spare_tile, spare_port, injected, 1, 3);
      check_pool(spare_tile, spare_port, 4, 0);
      env.wait_mesh(4000);
      traffic_stop("phase 2 traffic");
      bist_off_and_settle();
      foreach (tiles[i]) check_pool(tiles[i], ports[i], expected[i], 1);
      check_untouched(tiles, ports);
      set_bist(1);
      traffic_start();

      // Every slot of one more mesh pool until the port fails
      begin
        int tile;
        int port;
        do begin
          tile = $urandom_range(0, NT - 1);
          port = $urandom_range(1, PORTS - 1);
        end while (!port_has_neighbor(tile, port) || fault_table::faulty_slots(tile, port) != 0);
        injected = tb_clock::mesh_cycle;
        for (int s = 0; s < int'(pool_slots(port)); s++) fault_table::add(make_fault(tile, port, s, pick_site(), pick_kind()));
        note($sformatf("phase 3: every slot of tile %0d %s port faulty", tile, port_name(port)));
        deadline = detect_deadline(port, injected);
        while (!failed_seen[tile][port] && tb_clock::mesh_cycle <= deadline) env.wait_mesh(64);
        if (!failed_seen[tile][port]) begin
          fail($sformatf("phase 3: tile %0d %s port not failed by cycle %0d, %0d retirements", tile, port_name(port),
                         deadline, retired_seen[tile][port]));
        end else begin
          cut_link(tile, neighbor_of(tile, port - 1));
          note($sformatf("phase 3: port failed %0d cycles after the faults", failed_cycle[tile][port] - injected));
        end
      end
      env.wait_mesh(run_cycles != 0 ? run_cycles : 10000);
      traffic_stop("phase 3 traffic");
    endtask
  endclass

endpackage
