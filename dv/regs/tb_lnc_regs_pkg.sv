// Register block testbench classes

`ifndef TB_MESH_X
`define TB_MESH_X 4
`endif
`ifndef TB_MESH_Y
`define TB_MESH_Y 4
`endif
`ifndef TB_FLIT_W
`define TB_FLIT_W 256
`endif
`ifndef TB_NUM_VC
`define TB_NUM_VC 2
`endif
`ifndef TB_NUM_RVC
`define TB_NUM_RVC 3
`endif
`ifndef TB_VC_DEPTH
`define TB_VC_DEPTH 8
`endif
`ifndef TB_RVC_DEPTH
`define TB_RVC_DEPTH 4
`endif

package tb_lnc_regs_pkg;
  timeunit 1ps; timeprecision 1ps;

  localparam int MESH_X = `TB_MESH_X;
  localparam int MESH_Y = `TB_MESH_Y;
  localparam int FLIT_W = `TB_FLIT_W;
  localparam int NUM_VC = `TB_NUM_VC;
  localparam int NUM_RVC = `TB_NUM_RVC;
  localparam int VC_DEPTH = `TB_VC_DEPTH;
  localparam int RVC_DEPTH = `TB_RVC_DEPTH;
  localparam int PORT_VCS = 2 * (NUM_VC + NUM_RVC);
  localparam int SPARES_W = 3;
  localparam int RETIRED_W = 8;
  localparam int PORTS = 5;
  localparam int MESH_PORTS = 4;
  localparam int COUNTERS = 14;
  localparam int LINK_COUNTERS = 8;
  localparam int ACCESS_TIMEOUT = 400;
  localparam int NI_COUNT_W = lnc_pkg::NI_EVENT_W;
  localparam int NI_COUNT_MAX = 2 ** NI_COUNT_W - 1;
  localparam int CNT_DECERR = 5;
  localparam int CNT_SLVERR = 6;
  localparam int CNT_TIMEOUT = 7;

  // Register map of the specification
  localparam bit [11:0] ID = 12'h000;
  localparam bit [11:0] TILE_INFO = 12'h004;
  localparam bit [11:0] BUILD_INFO = 12'h008;
  localparam bit [11:0] ROUTE_CFG = 12'h010;
  localparam bit [11:0] BIST_CFG = 12'h014;
  localparam bit [11:0] LINK_CFG = 12'h018;
  localparam bit [11:0] ERROR_WINDOW = 12'h01C;
  localparam bit [11:0] NI_TIMEOUT = 12'h020;
  localparam bit [11:0] FAULT_MAP = 12'h040;
  localparam bit [11:0] FAULT_SET = 12'h044;
  localparam bit [11:0] FAULT_STATUS = 12'h04C;
  localparam bit [11:0] FAULT_ENABLE = 12'h050;
  localparam bit [11:0] SLOT_STATUS = 12'h080;
  localparam bit [11:0] VC_DEPTH_BASE = 12'h0A0;
  localparam bit [11:0] CNT_BASE = 12'h100;
  localparam bit [11:0] CNT_CLEAR = 12'h120;
  localparam bit [11:0] CNT_THRESHOLD = 12'h124;
  localparam bit [11:0] INT_STATUS = 12'h140;
  localparam bit [11:0] INT_ENABLE = 12'h144;
  localparam bit [11:0] PROBE_CNT_BASE = 12'h160;
  localparam bit [31:0] CLEAR_ALL = 32'h0001_1FFF;

  localparam bit [31:0] ROUTE_MASK = 32'h00FF_7FFF;
  localparam bit [31:0] BIST_MASK = 32'h80FF_FFFF;
  localparam bit [31:0] LINK_MASK = 32'h00FF_FFFF;
  localparam bit [31:0] HALF_MASK = 32'h0000_FFFF;
  localparam bit [31:0] FAULT_SET_MASK = 32'h0000_000F;
  localparam bit [31:0] INT_MASK = 32'h0000_001F;

  // Read-write registers with their reset values
  localparam bit [11:0] RW_ADDRS[9] = '{
      ROUTE_CFG,
      BIST_CFG,
      LINK_CFG,
      ERROR_WINDOW,
      NI_TIMEOUT,
      FAULT_SET,
      CNT_THRESHOLD,
      INT_ENABLE,
      FAULT_ENABLE
  };

  // CNT_CLEAR bit of counter i, past the stream fields from counter 13 on
  function automatic int clear_bit(int i);
    return (i < 13) ? i : i + 3;
  endfunction

  // Address of counter i
  function automatic bit [11:0] counter_addr(int i);
    if (i < LINK_COUNTERS) return CNT_BASE + 12'(4 * i);
    return PROBE_CNT_BASE + 12'(4 * (i - LINK_COUNTERS));
  endfunction

  // Inputs that read-only registers show
  typedef struct {
    bit [7:0] tile;
    bit [23:0] fault_map;
    bit router_dead;
    bit [SPARES_W-1:0] spares_free[PORTS];
    bit [RETIRED_W-1:0] retired[PORTS];
    bit port_failed[PORTS];
    bit [4:0] depth[PORTS][PORT_VCS];
  } live_t;

  // Events of one mesh cycle
  typedef struct {
    bit [3:0] crc_error;
    bit [3:0] replay;
    bit [3:0] link_died;
    bit [4:0] corrected;
    bit [4:0] poisoned;
    bit [4:0] port_failed;
    bit [4:0] slot_retired;
    bit [NI_COUNT_W-1:0] decerr;
    bit [NI_COUNT_W-1:0] slverr;
    bit [NI_COUNT_W-1:0] timeout;
    bit late_response;
    bit [2:0] probe_pulse;
    bit [2:0] notices;
    bit [2:0] dropped;
  } events_t;

  // Count of one NI event field, mostly small with a few large ones
  function automatic bit [NI_COUNT_W-1:0] ni_count(int percent, int low = 1);
    int pick = $urandom_range(99);
    if ($urandom_range(99) >= percent) return 0;
    if (pick < 80) return NI_COUNT_W'($urandom_range(low, 4));
    if (pick < 95) return NI_COUNT_W'($urandom_range(5, 15));
    return NI_COUNT_W'($urandom_range(16, NI_COUNT_MAX));
  endfunction

  // Increment of an NI counter in one cycle
  function automatic int ni_increment(events_t ev, int counter);
    case (counter)
      CNT_DECERR: return ev.decerr;
      CNT_SLVERR: return ev.slverr;
      CNT_TIMEOUT: return ev.timeout;
      default: return 0;
    endcase
  endfunction

  function automatic int ones(bit [7:0] value);
    int total = 0;
    for (int i = 0; i < 8; i++) total += value[i];
    return total;
  endfunction

  // Register model
  class regs_model;
    bit [31:0] route_cfg;
    bit [31:0] bist_cfg;
    bit [31:0] link_cfg;
    bit [31:0] error_window;
    bit [31:0] ni_timeout;
    bit [31:0] fault_set;
    bit [31:0] threshold;
    bit [31:0] count[COUNTERS];
    bit [4:0] status;
    bit [4:0] enable;
    bit fault_status;
    bit fault_enable;

    function new();
      reset();
    endfunction

    function void reset();
      route_cfg = 32'h0040_2680;
      bist_cfg = 32'h0010_0400;
      link_cfg = 32'h0010_1840;
      error_window = 32'h0000_1000;
      ni_timeout = 32'h0000_1000;
      fault_set = 0;
      threshold = 32'hFFFF_FFFF;
      foreach (count[i]) count[i] = 0;
      status = 0;
      enable = 0;
      fault_status = 0;
      fault_enable = 0;
    endfunction

    function void copy_from(regs_model other);
      route_cfg = other.route_cfg;
      bist_cfg = other.bist_cfg;
      link_cfg = other.link_cfg;
      error_window = other.error_window;
      ni_timeout = other.ni_timeout;
      fault_set = other.fault_set;
      threshold = other.threshold;
      count = other.count;
      status = other.status;
      enable = other.enable;
      fault_status = other.fault_status;
      fault_enable = other.fault_enable;
    endfunction

    function bit is_recovery(int vc);
      int per_class = NUM_VC + NUM_RVC;
      return (vc % per_class) >= NUM_VC;
    endfunction

    // Reset value of a VC depth at input port p
    function bit [4:0] reset_depth(int port, int vc);
      if (port == 0 && is_recovery(vc)) return 0;
      return is_recovery(vc) ? 5'(RVC_DEPTH) : 5'(VC_DEPTH);
    endfunction

    function bit [31:0] read_value(bit [11:0] addr, input live_t live, output bit mapped);
      bit [31:0] value = 0;
      mapped = 1;
      case (addr)
        ID: value = 32'h4C4E_0001;
        TILE_INFO: value = {15'd0, 1'b0, 4'(MESH_Y - 1), 4'(MESH_X - 1), live.tile};
        BUILD_INFO:
        value = {
          3'd0, 5'(RVC_DEPTH), 3'd0, 5'(VC_DEPTH), 2'(NUM_RVC), 2'(NUM_VC), 2'd0, 10'(FLIT_W)
        };
        ROUTE_CFG: value = route_cfg;
        BIST_CFG: value = bist_cfg;
        LINK_CFG: value = link_cfg;
        ERROR_WINDOW: value = error_window;
        NI_TIMEOUT: value = ni_timeout;
        FAULT_MAP: value = {7'd0, live.router_dead, live.fault_map};
        FAULT_SET: value = fault_set;
        FAULT_STATUS: value = 32'(fault_status);
        FAULT_ENABLE: value = 32'(fault_enable);
        CNT_CLEAR: value = 0;
        CNT_THRESHOLD: value = threshold;
        INT_STATUS: value = status;
        INT_ENABLE: value = enable;
        default: begin
          mapped = 0;
          if (addr[1:0] == 0 && addr >= SLOT_STATUS && addr <= SLOT_STATUS + 16) begin
            int p = (addr - SLOT_STATUS) / 4;
            mapped = 1;
            value  = {live.port_failed[p], 15'd0, live.retired[p], 5'd0, live.spares_free[p]};
          end
          if (addr[1:0] == 0 && addr >= VC_DEPTH_BASE && addr < VC_DEPTH_BASE + 12'h050 &&
              addr[3:2] != 3) begin
            int p = (addr - VC_DEPTH_BASE) / 16;
            int n = addr[3:2];
            mapped = 1;
            for (int i = 0; i < 4; i++) begin
              int vc = 4 * n + i;
              bit [4:0] depth = 0;
              if (vc < PORT_VCS && !(p == 0 && is_recovery(vc))) depth = live.depth[p][vc];
              value[8*i+:5] = depth;
            end
          end
          if (addr[1:0] == 0 && addr >= CNT_BASE && addr < CNT_BASE + 32) begin
            mapped = 1;
            value  = count[(addr-CNT_BASE)/4];
          end
          if (addr[1:0] == 0 && addr >= PROBE_CNT_BASE &&
              addr < PROBE_CNT_BASE + 4 * (COUNTERS - LINK_COUNTERS)) begin
            mapped = 1;
            value  = count[LINK_COUNTERS+(addr-PROBE_CNT_BASE)/4];
          end
        end
      endcase
      return value;
    endfunction

    // Predict one access and apply it
    function void access (bit write, bit [11:0] addr, bit [31:0] wdata, input live_t live,
                          output bit [31:0] rdata, output bit error);
      bit mapped;
      bit [31:0] value;
      value = read_value(addr, live, mapped);
      error = !mapped;
      rdata = (write || error) ? 0 : value;
      if (!write || error) return;
      case (addr)
        ROUTE_CFG: begin
          if (wdata[14:12] > 4) error = 1;
          else route_cfg = wdata & ROUTE_MASK;
        end
        BIST_CFG: bist_cfg = wdata & BIST_MASK;
        LINK_CFG: link_cfg = wdata & LINK_MASK;
        ERROR_WINDOW: error_window = wdata & HALF_MASK;
        NI_TIMEOUT: ni_timeout = wdata & HALF_MASK;
        FAULT_SET: fault_set = wdata & FAULT_SET_MASK;
        CNT_THRESHOLD: threshold = wdata;
        CNT_CLEAR: begin
          for (int i = 0; i < COUNTERS; i++) if (wdata[clear_bit(i)]) count[i] = 0;
        end
        INT_STATUS: status = status & ~wdata[4:0];
        INT_ENABLE: enable = wdata[4:0];
        FAULT_STATUS: if (wdata[0]) fault_status = 0;
        FAULT_ENABLE: fault_enable = wdata[0];
        default: ;
      endcase
    endfunction

    // Apply the events of one mesh cycle
    function void step(input events_t ev);
      int increment [COUNTERS];
      bit limit = 0;
      increment[0] = ones(8'(ev.crc_error));
      increment[1] = ones(8'(ev.replay));
      increment[2] = ones(8'(ev.corrected));
      increment[3] = ones(8'(ev.poisoned));
      increment[4] = ones(8'(ev.link_died));
      for (int i = CNT_DECERR; i <= CNT_TIMEOUT; i++) increment[i] = ni_increment(ev, i);
      for (int i = 0; i < 3; i++) increment[8+i] = ev.probe_pulse[2-i];
      increment[11] = ev.notices;
      increment[12] = ev.dropped;
      increment[13] = ev.late_response;
      for (int i = 0; i < COUNTERS; i++) begin
        longint next = longint'(count[i]) + increment[i];
        if (next > 64'hFFFF_FFFF) next = 64'hFFFF_FFFF;
        if (count[i] < threshold && next >= threshold) limit = 1;
        count[i] = 32'(next);
      end
      if (ev.link_died != 0) status[0] = 1;
      if (ev.port_failed != 0) status[1] = 1;
      if (ev.slot_retired != 0) status[2] = 1;
      if (limit) status[3] = 1;
      if (ev.timeout != 0) status[4] = 1;
    endfunction

    function bit irq();
      return |(status & enable) || (fault_status && fault_enable);
    endfunction

    function lnc_pkg::mesh_cfg_t cfg();
      lnc_pkg::mesh_cfg_t value;
      value.probe_ttl = route_cfg[7:0];
      value.detour_limit = route_cfg[11:8];
      value.k_distance = route_cfg[14:12];
      value.backoff_limit = route_cfg[23:16];
      value.bist_period = bist_cfg[15:0];
      value.bist_retention = bist_cfg[23:16];
      value.bist_enable = bist_cfg[31];
      value.heartbeat_timeout = link_cfg[7:0];
      value.replay_timeout = link_cfg[15:8];
      value.error_threshold = link_cfg[23:16];
      value.error_window = error_window[15:0];
      value.ni_timeout = ni_timeout[15:0];
      return value;
    endfunction
  endclass

  // Result of one APB access
  typedef struct {
    bit done;
    bit [31:0] rdata;
    bit error;
    int cycles;
  } result_t;

  // APB master
  class apb_driver;
    virtual tb_lnc_regs_if vif;

    function new(virtual tb_lnc_regs_if vif);
      this.vif = vif;
    endfunction

    task idle();
      vif.psel <= 0;
      vif.penable <= 0;
    endtask

    // Run one transfer from the next tile edge
    // The transfer is dropped when the tile reset is asserted, as a master in
    // the same reset domain would.
    task access (bit write, bit [11:0] addr, bit [31:0] wdata, output result_t result);
      result = '{done: 0, rdata: 0, error: 0, cycles: 0};
      @(posedge vif.clk_tile);
      #1;
      vif.psel <= 1;
      vif.penable <= 0;
      vif.pwrite <= write;
      vif.paddr <= addr;
      vif.pwdata <= write ? wdata : $urandom;
      @(posedge vif.clk_tile);
      #1;
      if (!vif.rst_tile_n) begin
        idle();
        return;
      end
      vif.penable <= 1;
      forever begin
        @(negedge vif.clk_tile);
        if (!vif.rst_tile_n) begin
          idle();
          return;
        end
        if (vif.pready) begin
          result.done  = 1;
          result.rdata = vif.prdata;
          result.error = vif.pslverr;
          @(posedge vif.clk_tile);
          #1;
          idle();
          return;
        end
        result.cycles++;
        if (result.cycles > ACCESS_TIMEOUT) begin
          $fatal(1, "access to %h took over %0d tile cycles", addr, ACCESS_TIMEOUT);
        end
      end
    endtask
  endclass

  // Stimulus, checks and test sequences
  class regs_env;
    virtual tb_lnc_regs_if vif;
    regs_model model;
    apb_driver apb;
    live_t live;
    int errors;
    int accesses;
    int slverr_count;
    bit events_on;
    bit ni_steady;
    int event_percent;
    events_t script[$];
    longint mesh_edges;
    bit recording;
    events_t applied[longint];

    function new(virtual tb_lnc_regs_if vif);
      this.vif = vif;
      model = new();
      apb = new(vif);
      errors = 0;
      accesses = 0;
      events_on = 0;
      ni_steady = 0;
      event_percent = 20;
      mesh_edges = 0;
      recording = 0;
    endfunction

    function void fail(string message);
      errors++;
      $error("%s", message);
    endfunction

    // Drive live inputs at their reset state
    task live_reset();
      live.tile = {4'($urandom_range(MESH_Y - 1)), 4'($urandom_range(MESH_X - 1))};
      live.fault_map = 0;
      live.router_dead = 0;
      for (int p = 0; p < PORTS; p++) begin
        live.spares_free[p] = 2;
        live.retired[p] = 0;
        live.port_failed[p] = 0;
        for (int vc = 0; vc < PORT_VCS; vc++) begin
          live.depth[p][vc] = model.reset_depth(p, vc);
        end
      end
      drive_live();
    endtask

    // Change live inputs at random
    // Local recovery VCs get a value too, because they must read as 0.
    task live_random();
      live.fault_map   = 24'($urandom);
      live.router_dead = 1'($urandom);
      for (int p = 0; p < PORTS; p++) begin
        live.spares_free[p] = 3'($urandom);
        live.retired[p] = 8'($urandom);
        live.port_failed[p] = 1'($urandom);
        for (int vc = 0; vc < PORT_VCS; vc++) live.depth[p][vc] = 5'($urandom_range(16));
      end
      drive_live();
    endtask

    // A change of the fault state out of reset raises FAULT_STATUS
    task drive_live();
      if (vif.rst_mesh_n && {live.router_dead, live.fault_map} != {vif.router_dead, vif.fault_map}) begin
        model.fault_status = 1;
      end
      vif.tile <= live.tile;
      vif.fault_map <= live.fault_map;
      vif.router_dead <= live.router_dead;
      for (int p = 0; p < PORTS; p++) begin
        vif.slot_spares_free[p] <= live.spares_free[p];
        vif.slot_retired[p] <= live.retired[p];
        vif.slot_port_failed[p] <= live.port_failed[p];
        for (int vc = 0; vc < PORT_VCS; vc++) vif.vc_depths[p][vc] <= live.depth[p][vc];
      end
    endtask

    // Pick random clock periods
    task random_clocks(output int tile_half, output int mesh_half);
      case ($urandom_range(
          3
      ))
        0: begin
          tile_half = 1250;
          mesh_half = 938;
        end
        1: begin
          tile_half = $urandom_range(400, 3000);
          mesh_half = $urandom_range(400, 600);
        end
        2: begin
          tile_half = $urandom_range(400, 600);
          mesh_half = $urandom_range(400, 3000);
        end
        default: begin
          tile_half = $urandom_range(400, 2500);
          mesh_half = $urandom_range(400, 2500);
        end
      endcase
      $display("[%0t] clocks: tile half period %0d ps, mesh half period %0d ps", $time, tile_half,
               mesh_half);
    endtask

    // Drive events and step the model on every mesh edge
    task run_events();
      events_t ev;
      forever begin
        @(negedge vif.clk_mesh);
        ev = '{default: 0};
        if (script.size() != 0) begin
          ev = script.pop_front();
        end else if (events_on) begin
          if ($urandom_range(99) < event_percent) ev.crc_error = 4'($urandom);
          if ($urandom_range(99) < event_percent) ev.replay = 4'($urandom);
          if ($urandom_range(99) < event_percent / 4) ev.link_died = 4'($urandom);
          if ($urandom_range(99) < event_percent) ev.corrected = 5'($urandom);
          if ($urandom_range(99) < event_percent) ev.poisoned = 5'($urandom);
          if ($urandom_range(99) < event_percent / 4) ev.port_failed = 5'($urandom);
          if ($urandom_range(99) < event_percent / 4) ev.slot_retired = 5'($urandom);
          ev.decerr = ni_count(event_percent);
          ev.slverr = ni_count(event_percent);
          ev.timeout = ni_count(event_percent / 2);
          ev.late_response = 1'($urandom);
          for (int i = 0; i < 3; i++) ev.probe_pulse[i] = ($urandom_range(99) < event_percent);
          if ($urandom_range(99) < event_percent) ev.notices = 3'($urandom_range(1, 5));
          if ($urandom_range(99) < event_percent) ev.dropped = 3'($urandom_range(1, 7));
        end
        if (ni_steady) begin
          ev.decerr  = ni_count(100, 2);
          ev.slverr  = ni_count(100, 2);
          ev.timeout = ni_count(100, 2);
        end
        vif.router_events.crc_error <= ev.crc_error;
        vif.router_events.replay <= ev.replay;
        vif.router_events.link_died <= ev.link_died;
        vif.router_events.corrected <= ev.corrected;
        vif.router_events.poisoned <= ev.poisoned;
        vif.router_events.port_failed <= ev.port_failed;
        vif.router_events.slot_retired <= ev.slot_retired;
        vif.ni_events.decerr <= ev.decerr;
        vif.ni_events.slverr <= ev.slverr;
        vif.ni_events.timeout <= ev.timeout;
        vif.ni_events.late_response <= ev.late_response;
        vif.router_events.probe <= lnc_pkg::probe_events_t'({ev.probe_pulse, ev.notices, ev.dropped});
        @(posedge vif.clk_mesh);
        mesh_edges++;
        if (recording) applied[mesh_edges] = ev;
        if (vif.rst_mesh_n) model.step(ev);
      end
    endtask

    // Drive listed events, one a mesh cycle, and let them reach the counters
    task run_script(events_t cycles[$]);
      script = cycles;
      while (script.size() != 0) @(posedge vif.clk_mesh);
      repeat (3) @(posedge vif.clk_mesh);
    endtask

    // Run events for a number of mesh cycles, with no access in flight
    task event_burst(int cycles);
      events_on = 1;
      repeat (cycles) @(posedge vif.clk_mesh);
      events_on = 0;
      repeat (2) @(posedge vif.clk_mesh);
    endtask

    // Compare the mesh outputs with the model
    function void check_outputs(string where);
      lnc_pkg::mesh_cfg_t expected = model.cfg();
      if (vif.cfg !== expected) begin
        fail($sformatf("%s: cfg %h, expected %h", where, vif.cfg, expected));
      end
      if (vif.soft_link_dead !== model.fault_set[3:0]) begin
        fail($sformatf(
             "%s: soft_link_dead %b, expected %b", where, vif.soft_link_dead, model.fault_set[3:0]
             ));
      end
    endfunction

    // Wait out the irq synchronizer and compare
    task check_irq(string where);
      repeat (2) @(posedge vif.clk_mesh);
      repeat (4) @(posedge vif.clk_tile);
      @(negedge vif.clk_tile);
      if (vif.irq !== model.irq()) begin
        fail($sformatf(
             "%s: irq %b, expected %b (status %b enable %b)",
             where,
             vif.irq,
             model.irq(),
             model.status,
             model.enable
             ));
      end
    endtask

    // One access checked against the model
    task checked(bit write, bit [11:0] addr, bit [31:0] wdata, output bit [31:0] rdata);
      result_t result;
      bit [31:0] expected;
      bit expected_error;
      model.access(write, addr, wdata, live, expected, expected_error);
      apb.access(write, addr, wdata, result);
      accesses++;
      rdata = result.rdata;
      if (!result.done) begin
        fail($sformatf("access to %h was not answered", addr));
        return;
      end
      if (result.error) slverr_count++;
      if (result.error !== expected_error) begin
        fail($sformatf(
             "%s %h: PSLVERR %b, expected %b",
             write ? "write" : "read",
             addr,
             result.error,
             expected_error
             ));
      end
      if (!write && result.rdata !== expected) begin
        fail($sformatf("read %h: %h, expected %h", addr, result.rdata, expected));
      end
      check_outputs($sformatf("after %s %h", write ? "write" : "read", addr));
    endtask

    task read(bit [11:0] addr);
      bit [31:0] unused;
      checked(0, addr, 0, unused);
    endtask

    task write(bit [11:0] addr, bit [31:0] data);
      bit [31:0] unused;
      checked(1, addr, data, unused);
    endtask

    // Every mapped address
    function void mapped_addrs(ref bit [11:0] addrs[$]);
      addrs = {
        ID,
        TILE_INFO,
        BUILD_INFO,
        ROUTE_CFG,
        BIST_CFG,
        LINK_CFG,
        ERROR_WINDOW,
        NI_TIMEOUT,
        FAULT_MAP,
        FAULT_SET,
        FAULT_STATUS,
        FAULT_ENABLE,
        CNT_CLEAR,
        CNT_THRESHOLD,
        INT_STATUS,
        INT_ENABLE
      };
      for (int p = 0; p < PORTS; p++) addrs.push_back(SLOT_STATUS + 12'(4 * p));
      for (int p = 0; p < PORTS; p++)
      for (int n = 0; n < 3; n++) addrs.push_back(VC_DEPTH_BASE + 12'(16 * p + 4 * n));
      for (int i = 0; i < COUNTERS; i++) addrs.push_back(counter_addr(i));
    endfunction

    // Reset values, with the literal values of the specification
    task check_reset_values();
      bit [11:0] addrs  [$];
      bit [31:0] value;
      bit [31:0] literal[bit [11:0]];
      literal[ID] = 32'h4C4E_0001;
      literal[ROUTE_CFG] = 32'h0040_2680;
      literal[BIST_CFG] = 32'h0010_0400;
      literal[LINK_CFG] = 32'h0010_1840;
      literal[ERROR_WINDOW] = 32'h0000_1000;
      literal[NI_TIMEOUT] = 32'h0000_1000;
      literal[FAULT_SET] = 0;
      literal[CNT_CLEAR] = 0;
      literal[CNT_THRESHOLD] = 32'hFFFF_FFFF;
      literal[INT_STATUS] = 0;
      literal[INT_ENABLE] = 0;
      literal[FAULT_MAP] = 0;
      literal[FAULT_STATUS] = 0;
      literal[FAULT_ENABLE] = 0;
      for (int p = 0; p < PORTS; p++) literal[SLOT_STATUS+12'(4*p)] = 32'h0000_0002;
      for (int i = 0; i < COUNTERS; i++) literal[counter_addr(i)] = 0;
      if (NUM_VC == 2 && NUM_RVC == 3 && VC_DEPTH == 8 && RVC_DEPTH == 4 && FLIT_W == 256) begin
        literal[BUILD_INFO] = 32'h0408_E100;
        literal[VC_DEPTH_BASE] = 32'h0000_0808;
        literal[VC_DEPTH_BASE+4] = 32'h0008_0800;
        literal[VC_DEPTH_BASE+8] = 32'h0000_0000;
        for (int p = 1; p < PORTS; p++) begin
          literal[VC_DEPTH_BASE+12'(16*p)]   = 32'h0404_0808;
          literal[VC_DEPTH_BASE+12'(16*p+4)] = 32'h0408_0804;
          literal[VC_DEPTH_BASE+12'(16*p+8)] = 32'h0000_0404;
        end
      end
      mapped_addrs(addrs);
      foreach (addrs[i]) begin
        checked(0, addrs[i], 0, value);
        if (literal.exists(addrs[i]) && value !== literal[addrs[i]]) begin
          fail($sformatf(
               "reset value of %h is %h, specification gives %h", addrs[i], value, literal[addrs[i]]
               ));
        end
      end
      if (model.cfg() !== lnc_pkg::MESH_CFG_RESET) fail("model reset differs from MESH_CFG_RESET");
      $display("[%0t] reset values of %0d registers checked", $time, addrs.size());
    endtask

    // Write ones, zeros and a random value to every register
    task check_access_types();
      bit [11:0] addrs[$];
      mapped_addrs(addrs);
      foreach (addrs[i]) begin
        write(addrs[i], 32'hFFFF_FFFF);
        read(addrs[i]);
        write(addrs[i], 32'h0000_0000);
        read(addrs[i]);
        write(addrs[i], $urandom);
        read(addrs[i]);
      end
      $display("[%0t] access types of %0d registers checked", $time, addrs.size());
    endtask

    // Misaligned, unmapped and refused accesses
    task check_errors();
      bit [11:0] addrs[$];
      bit [11:0] holes[$] = '{
          12'h00C,
          12'h024,
          12'h03C,
          12'h048,
          12'h07C,
          12'h094,
          12'h09C,
          12'h0AC,
          12'h0BC,
          12'h0EC,
          12'h0F0,
          12'h0FC,
          12'h128,
          12'h13C,
          12'h148,
          12'hFFC
      };
      mapped_addrs(addrs);
      foreach (addrs[i]) begin
        for (int offset = 1; offset < 4; offset++) begin
          write(addrs[i] + 12'(offset), $urandom);
          read(addrs[i] + 12'(offset));
        end
      end
      foreach (holes[i]) begin
        write(holes[i], $urandom);
        read(holes[i]);
      end
      for (int i = 0; i < 20; i++) begin
        bit [31:0] data = $urandom;
        data[14:12] = 3'($urandom_range(5, 7));
        write(ROUTE_CFG, data);
        read(ROUTE_CFG);
      end
      $display("[%0t] error cases checked, %0d PSLVERR so far", $time, slverr_count);
    endtask

    // Random accesses against the model
    task random_accesses(int count);
      bit [11:0] addrs[$];
      mapped_addrs(addrs);
      for (int i = 0; i < count; i++) begin
        bit [11:0] addr;
        bit [31:0] data = $urandom;
        int pick = $urandom_range(99);
        if (pick < 70) addr = addrs[$urandom_range(addrs.size()-1)];
        else if (pick < 85) addr = 12'($urandom) & 12'hFFC;
        else addr = 12'($urandom);
        if (addr == ROUTE_CFG && $urandom_range(1)) data[14:12] = 3'($urandom_range(4));
        if ($urandom_range(9) == 0) live_random();
        if ($urandom_range(3) == 0) begin
          repeat ($urandom_range(5)) @(posedge vif.clk_tile);
        end
        if ($urandom_range(1)) write(addr, data);
        else read(addr);
        if (i % 200 == 199) $display("[%0t] %0d random accesses", $time, i + 1);
      end
    endtask
  endclass

endpackage
