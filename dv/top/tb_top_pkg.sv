// Top testbench transactions, reference model and scoreboard

`ifndef TB_TOP_MESH_X
`define TB_TOP_MESH_X 4
`endif
`ifndef TB_TOP_MESH_Y
`define TB_TOP_MESH_Y 4
`endif
`ifndef TB_TOP_FLIT_W
`define TB_TOP_FLIT_W 256
`endif
`ifndef TB_TOP_NUM_VC
`define TB_TOP_NUM_VC 2
`endif
`ifndef TB_TOP_VC_DEPTH
`define TB_TOP_VC_DEPTH 8
`endif

package tb_top_pkg;

  localparam int unsigned MESH_X = `TB_TOP_MESH_X;
  localparam int unsigned MESH_Y = `TB_TOP_MESH_Y;
  localparam int unsigned NT = MESH_X * MESH_Y;
  localparam int unsigned ADDR_W = 40;
  localparam int unsigned TILE_LSB = 32;
  localparam int unsigned BUS_BYTES = 8;
  localparam int unsigned BUS_MASK = BUS_BYTES - 1;
  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned OWNER_W = NT > 64 ? 8 : NT > 16 ? 6 : 4;
  localparam int unsigned OFFSET_W = 28 - OWNER_W;
  localparam int unsigned PAGES_PER_AREA = NT > 64 ? 16 : NT > 16 ? 64 : 256;

  // Transaction tags of one initiator port
  localparam int PORT_TAGS = 64;

  // Build parameters, set by the file list
  // The VC names differ from NUM_VC and VC_DEPTH because tb_top_bist also imports
  // tb_top_bist_pkg, which declares those.
  localparam int unsigned FLIT_W = `TB_TOP_FLIT_W;
  localparam int unsigned NORMAL_VCS = `TB_TOP_NUM_VC;
  localparam int unsigned NORMAL_DEPTH = `TB_TOP_VC_DEPTH;
  localparam int unsigned RECOVERY_VCS = lnc_pkg::NUM_RVC_DEFAULT;
  localparam int unsigned RECOVERY_DEPTH = lnc_pkg::RVC_DEPTH_DEFAULT;
  localparam int unsigned LINK_W = lnc_pkg::link_word_w(FLIT_W);

  // Longest packet in flits, a 256-beat write with its strobes
  localparam int unsigned LONGEST_PACKET = FLIT_W == 64 ? 515 : FLIT_W == 128 ? 258 : FLIT_W == 256 ? 87 : 38;

  // The tile field covers every coordinate of a 16-wide mesh, so an address outside it exists
  // only in a narrower dimension.
  localparam bit OUTSIDE_EXISTS = MESH_X < 16 || MESH_Y < 16;

  typedef bit [ADDR_W-1:0] addr_t;

  localparam bit [1:0] OKAY = 2'b00;
  localparam bit [1:0] EXOKAY = 2'b01;
  localparam bit [1:0] SLVERR = 2'b10;
  localparam bit [1:0] DECERR = 2'b11;

  localparam bit [1:0] BURST_FIXED = 2'd0;
  localparam bit [1:0] BURST_INCR = 2'd1;
  localparam bit [1:0] BURST_WRAP = 2'd2;

  // Address areas inside a tile, offset bits 31:28
  // Bits 27:24 (27:22 above 16 tiles, 27:20 above 64) name the initiator that owns the area, so a request seen at a
  // target port tells its source.
  typedef enum bit [3:0] {
    AREA_PATTERN = 4'h0,
    AREA_DATA    = 4'h1,
    AREA_SLVERR  = 4'h2,
    AREA_DECERR  = 4'h3,
    AREA_SILENT  = 4'h4,
    AREA_STALL   = 4'h5,
    AREA_FIFO    = 4'hF
  } area_e;

  // Error areas answer with an error on beats whose address has this bit set
  localparam int unsigned ERROR_BIT = 11;

  function automatic string resp_name(bit [1:0] resp);
    case (resp)
      OKAY: return "OKAY";
      EXOKAY: return "EXOKAY";
      SLVERR: return "SLVERR";
      default: return "DECERR";
    endcase
  endfunction

  function automatic int tile_of(int x, int y);
    return y * MESH_X + x;
  endfunction

  function automatic int tile_x(int tile);
    return tile % MESH_X;
  endfunction

  function automatic int tile_y(int tile);
    return tile / MESH_X;
  endfunction

  // Build an address from a raw tile field, area, owner and offset
  function automatic addr_t make_addr(bit [7:0] tile_field, area_e area, int owner, int unsigned page,
                                      int unsigned offset);
    addr_t addr;
    addr = '0;
    addr[TILE_LSB+:8] = tile_field;
    addr[31:28] = area;
    addr[OFFSET_W+:OWNER_W] = OWNER_W'(owner);
    addr[OFFSET_W-1:0] = OFFSET_W'(page * PAGE_BYTES + offset);
    return addr;
  endfunction

  function automatic bit [7:0] tile_field(int tile);
    return {4'(tile_y(tile)), 4'(tile_x(tile))};
  endfunction

  // Destination tile of an address, or -1 outside the mesh
  function automatic int decode_tile(addr_t addr);
    int x;
    int y;
    x = int'(addr[TILE_LSB+:4]);
    y = int'(addr[TILE_LSB+4+:4]);
    if (x >= MESH_X || y >= MESH_Y) return -1;
    return tile_of(x, y);
  endfunction

  function automatic area_e area_of(addr_t addr);
    return area_e'(addr[31:28]);
  endfunction

  function automatic int owner_of(addr_t addr);
    return int'(addr[OFFSET_W+:OWNER_W]);
  endfunction

  // Content of memory that was never written
  function automatic bit [7:0] pattern_byte(addr_t addr);
    bit [31:0] mix;
    mix = 32'(addr[ADDR_W-1:0]) ^ 32'(addr >> 29);
    mix = mix * 32'h9E37_79B1;
    return mix[23:16] ^ mix[7:0];
  endfunction

  // Shared cycle counts
  class tb_clock;
    static longint mesh_cycle = 0;
    static int assertion_errors = 0;

    static function void assertion_failed(string text);
      assertion_errors++;
      $error("[%0d] %s", mesh_cycle, text);
    endfunction
  endclass

  // Head flits at the local port of every router
  class head_probe;
    static bit        enabled = 0;
    static longint    cycle[2][NT][$];
    static bit [63:0] head[2][NT][$];

    static function void clear();
      for (int side = 0; side < 2; side++) begin
        for (int t = 0; t < NT; t++) begin
          cycle[side][t].delete();
          head[side][t].delete();
        end
      end
    endfunction

    static function void record(bit eject, int tile, bit [63:0] flit_head);
      if (!enabled) return;
      cycle[eject][tile].push_back(tb_clock::mesh_cycle);
      head[eject][tile].push_back(flit_head);
    endfunction

    // Cycle of the first head with this source, destination and message, or -1
    static function longint find(bit eject, int tile, int source, int target, lnc_pkg::msg_e msg);
      for (int i = 0; i < head[eject][tile].size(); i++) begin
        lnc_pkg::head_t fields = lnc_pkg::head_t'(head[eject][tile][i]);
        if (fields.src == tile_field(source) && fields.dst == tile_field(target) && fields.msg == msg)
          return cycle[eject][tile][i];
      end
      return -1;
    endfunction

    // Offered load and packet latency, NI to NI as for the latency figure
    static bit     measuring = 0;
    static longint flits[2][NT];
    static longint last_flit[2] = '{-1, -1};
    static longint latency_sum;
    static longint latency_count;
    static longint latency_worst;
    static longint measure_start;
    static longint open_heads[bit [63:0]][$];

    static function void start_measure();
      foreach (flits[side, t]) flits[side][t] = 0;
      latency_sum = 0;
      latency_count = 0;
      latency_worst = 0;
      open_heads.delete();
      measure_start = tb_clock::mesh_cycle;
      measuring = 1;
    endfunction

    // Fields that stay the same from inject to eject
    static function bit [63:0] packet_key(bit [63:0] flit_head);
      lnc_pkg::head_t fields = lnc_pkg::head_t'(flit_head);
      return 64'({fields.ptype, fields.msg, fields.ret, fields.mclass, fields.src, fields.dst});
    endfunction

    static function void flit(bit eject, int tile, bit is_head, bit [63:0] data);
      bit [63:0] key;
      last_flit[eject] = tb_clock::mesh_cycle;
      if (!measuring) return;
      flits[eject][tile]++;
      if (!is_head) return;
      key = packet_key(data);
      if (!eject) begin
        open_heads[key].push_back(tb_clock::mesh_cycle);
      end else if (open_heads.exists(key) && open_heads[key].size() != 0) begin
        longint latency = tb_clock::mesh_cycle - open_heads[key].pop_front() + 2;
        latency_sum += latency;
        latency_count++;
        if (latency > latency_worst) latency_worst = latency;
      end
    endfunction

    static function real mean_latency();
      return latency_count == 0 ? 0.0 : real'(latency_sum) / real'(latency_count);
    endfunction

    // Flits injected per tile and mesh cycle since the start of the measurement
    static function real offered_load();
      longint total = 0;
      longint cycles = tb_clock::mesh_cycle - measure_start;
      for (int t = 0; t < NT; t++) total += flits[0][t];
      return cycles <= 0 ? 0.0 : real'(total) / real'(cycles) / real'(NT);
    endfunction
  endclass

  // Link words as they arrive at each tile, with replays counted once
  class link_watch;
    static bit        seq_known[NT][4];
    static bit [3:0]  seq_next[NT][4];
    static longint    flits;
    static longint    probes;
    static longint    nack_busy;
    static longint    nack_other;
    static longint    kills;
    static longint    kills_cut;
    static longint    completes;
    static longint    aborts;
    static longint    last_flit = -1;
    static longint    port_flits[NT][4];

    // Packets that switched to a circuit, one per first attempt seen on a link
    // A first attempt is a probe out of hold mode, named by its launch tag. The
    // tag repeats on every hop of the attempt and comes round again only after
    // 2**LAUNCH_SEQ_W launches of its context, far more than 4,096 cycles.
    static longint    circuit_packets;
    static longint    launch_seen[bit [31:0]];

    // Links crossed by one packet, by receiving tile and port
    static bit        watching;
    static bit [7:0]  watch_source;
    static bit [7:0]  watch_target;
    static bit        watch_write;
    static int        crossed_tile[$];
    static int        crossed_port[$];
    static bit        open[NT][4];
    static bit [3:0]  open_vc[NT][4];
    static int        body_flits[NT][4];
    static bit        tail_seen[NT][4];

    static function void clear_counts();
      flits = 0;
      probes = 0;
      nack_busy = 0;
      nack_other = 0;
      kills = 0;
      kills_cut = 0;
      completes = 0;
      aborts = 0;
      circuit_packets = 0;
      launch_seen.delete();
    endfunction

    static function void forget(int tile, int port);
      seq_known[tile][port] = 0;
      open[tile][port] = 0;
    endfunction

    static function void watch(int source, int target, bit write);
      watching = 1;
      watch_source = tile_field(source);
      watch_target = tile_field(target);
      watch_write = write;
      crossed_tile.delete();
      crossed_port.delete();
      foreach (open[t, p]) begin
        open[t][p] = 0;
        body_flits[t][p] = 0;
        tail_seen[t][p] = 0;
      end
    endfunction

    static function void word(int tile, int port, lnc_pkg::link_ctl_t ctl, bit [63:0] data);
      lnc_pkg::head_t fields = lnc_pkg::head_t'(data);
      bit sequenced = ctl.has_flit || ctl.credit.op != lnc_pkg::CREDIT_NONE || ctl.circ.op != lnc_pkg::CIRC_NONE;
      if (!sequenced) return;

      // Skip replayed words
      if (seq_known[tile][port] && ctl.seq != seq_next[tile][port]) return;
      seq_known[tile][port] = 1;
      seq_next[tile][port] = ctl.seq + 4'd1;

      // Count circuit messages
      case (ctl.circ.op)
        lnc_pkg::CIRC_NACK: begin
          if (ctl.circ.cause.busy) nack_busy++;
          else nack_other++;
        end
        lnc_pkg::CIRC_KILL: begin
          kills++;
          if (ctl.circ.cut) kills_cut++;
        end
        lnc_pkg::CIRC_COMPLETE: completes++;
        lnc_pkg::CIRC_ABORT: aborts++;
        default: ;
      endcase
      if (!ctl.has_flit) return;
      flits++;
      port_flits[tile][port]++;
      last_flit = tb_clock::mesh_cycle;
      if (ctl.sb.kind inside {lnc_pkg::FLIT_HEAD, lnc_pkg::FLIT_SINGLE} && fields.ptype == lnc_pkg::PKT_PROBE) begin
        lnc_pkg::probe_head_t probe = lnc_pkg::probe_head_t'(data);
        bit [31:0] tag = 32'({probe.mclass, probe.switch_tile, probe.switch_context, probe.launch_seq});
        probes++;
        if (!probe.hold && (!launch_seen.exists(tag) || tb_clock::mesh_cycle - launch_seen[tag] > 4096)) begin
          circuit_packets++;
        end
        launch_seen[tag] = tb_clock::mesh_cycle;
        return;
      end

      // Follow the watched packet
      if (!watching) return;
      if (ctl.sb.kind inside {lnc_pkg::FLIT_HEAD, lnc_pkg::FLIT_SINGLE}) begin
        if (fields.ptype == lnc_pkg::PKT_DATA && fields.src == watch_source && fields.dst == watch_target &&
            fields.ret.write == watch_write && fields.mclass == 1'b0) begin
          open[tile][port] = ctl.sb.kind == lnc_pkg::FLIT_HEAD;
          open_vc[tile][port] = ctl.sb.vc;
          body_flits[tile][port] = 0;
          tail_seen[tile][port] = ctl.sb.kind == lnc_pkg::FLIT_SINGLE;
          crossed_tile.push_back(tile);
          crossed_port.push_back(port);
        end
      end else if (open[tile][port] && ctl.sb.vc == open_vc[tile][port]) begin
        body_flits[tile][port]++;
        if (ctl.sb.kind == lnc_pkg::FLIT_TAIL) begin
          tail_seen[tile][port] = 1;
          open[tile][port] = 0;
        end
      end
    endfunction
  endclass

  // VC grants and fault map changes inside every router, and forced link deaths
  // A grant is ovc[p].va_valid of lnc_ovc_if, the allocator's VC grant at output p,
  // so a head wins its VC toward p in a cycle in which it is high. A death is the
  // first cycle in which the router's fault map (faults.map.own_dead) shows it.
  class router_watch;
    static bit     enabled;
    static longint granted[NT][4][$];
    static longint map_dead[NT][4];
    static longint link_dead[NT][4];
    static bit     armed[NT][4];
    static longint force_at[NT][4];
    static bit     applied[NT][4];
    static longint applied_cycle[NT][4];
    static bit     decision[NT][4];

    static function void clear();
      foreach (map_dead[t, m]) begin
        granted[t][m].delete();
        map_dead[t][m] = -1;
        link_dead[t][m] = -1;
      end
    endfunction

    // Kill one router's side of a link from a given cycle on
    static function void arm(int tile, int direction, longint cycle);
      force_at[tile][direction] = cycle;
      armed[tile][direction] = 1;
    endfunction

    static function void disarm_all();
      foreach (armed[t, m]) armed[t][m] = 0;
    endfunction

    // Hand a death to the next falling edge through the rising edge between
    // The hierarchical Verilator build calls its tap here instead, which
    // latches the death inside the router.
    static function void decide(int x, int y, int direction, bit dead);
      decision[tile_of(x, y)][direction] = dead;
    endfunction

    static function bit decided(int x, int y, int direction);
      return decision[tile_of(x, y)][direction];
    endfunction

    // First VC grant toward a mesh port at or after a cycle, or -1
    static function longint first_grant(int tile, int direction, longint from);
      for (int i = 0; i < granted[tile][direction].size(); i++) begin
        if (granted[tile][direction][i] >= from) return granted[tile][direction][i];
      end
      return -1;
    endfunction

    static function string grants_near(int tile, int direction, longint around);
      string text = "";
      for (int i = 0; i < granted[tile][direction].size(); i++) begin
        longint delta = granted[tile][direction][i] - around;
        if (delta >= -4 && delta <= 4) text = {text, $sformatf(" %0d", delta)};
      end
      return text == "" ? " none" : text;
    endfunction
  endclass

  // Forces on the link wires between tiles, by receiving tile and mesh port
  class link_force;
    static bit     cut[NT][4];
    static int     flip_bits[NT][4];
    static longint flipped[NT][4];

    static function longint total_flipped();
      longint total = 0;
      foreach (flipped[t, p]) total += flipped[t][p];
      return total;
    endfunction
  endclass

  // One AXI transaction at an initiator port
  class axi_txn;
    rand bit       write;
    rand bit [7:0] id;
    rand bit [7:0] len;
    rand bit [2:0] size;
    rand bit [1:0] burst;
    rand bit [3:0] qos;
    rand bit [3:0] cache;
    rand bit [2:0] prot;
    rand bit [1:0] length_class;
    bit            lock;

    constraint c_size {size <= 3;}
    constraint c_burst {
      burst dist {BURST_INCR := 6, BURST_FIXED := 1, BURST_WRAP := 2};
    }
    constraint c_length_class {length_class dist {0 := 3, 1 := 4, 2 := 2, 3 := 1};}
    constraint c_len {
      burst == BURST_FIXED -> len < 16;
      burst == BURST_WRAP -> len inside {1, 3, 7, 15};
      burst == BURST_INCR && length_class == 0 -> len == 0;
      burst == BURST_INCR && length_class == 1 -> len inside {[1 : 15]};
      burst == BURST_INCR && length_class == 2 -> len inside {[16 : 63]};
      burst == BURST_INCR && length_class == 3 -> len inside {[64 : 255]};
    }

    // Identity
    int            source;
    int            target;
    int            seq;
    addr_t         addr;

    // Write data
    bit [63:0]     wdata[];
    bit [7:0]      wstrb[];

    // Prediction
    bit [1:0]      expected_resp[];
    bit [63:0]     expected_data[];
    bit [7:0]      expected_mask[];
    bit            expect_land;
    bit            reset_hit;
    bit            timeout_expected;
    bit            fifo_read;
    bit            unreachable;
    bit            cut_hit;
    bit            decerr_required;
    bit            over_capacity;
    bit [1:0]      normal_resp[];

    // Observation
    longint        queued_cycle = -1;
    longint        accept_cycle = -1;
    longint        response_cycle = -1;
    longint        first_beat_cycle = -1;
    longint        land_cycle = -1;
    longint        target_b_cycle = -1;
    longint        resolved_cycle = -1;
    int            w_beats_sent;
    int            land_count;
    bit            accepted;
    bit            done;
    bit            abandoned;
    bit [1:0]      got_resp[];
    bit [63:0]     got_data[];

    function void post_randomize();
      lock = 1'b0;
    endfunction

    function int beats();
      return int'(len) + 1;
    endfunction

    function int unsigned bytes_per_beat();
      return 1 << size;
    endfunction

    // Byte address of beat k, from the AXI burst rules
    function addr_t beat_addr(int k);
      addr_t aligned;
      addr_t wrap_size;
      addr_t wrap_base;
      addr_t next;
      aligned = (addr >> size) << size;
      if (k == 0) return addr;
      case (burst)
        BURST_FIXED: return addr;
        BURST_WRAP: begin
          wrap_size = addr_t'(beats()) << size;
          wrap_base = (addr / wrap_size) * wrap_size;
          next = aligned + (addr_t'(k) << size);
          if (next >= wrap_base + wrap_size) next = next - wrap_size;
          return next;
        end
        default: return aligned + (addr_t'(k) << size);
      endcase
    endfunction

    // Byte lanes of beat k
    function bit [7:0] lanes(int k);
      addr_t start;
      int unsigned lower;
      int unsigned upper;
      bit [7:0] mask;
      start = beat_addr(k);
      lower = int'(start[2:0]);
      upper = int'(((start >> size) << size) & addr_t'(BUS_MASK)) + bytes_per_beat() - 1;
      mask = '0;
      for (int unsigned lane = lower; lane <= upper; lane++) mask[lane] = 1'b1;
      return mask;
    endfunction

    // Pick a legal offset inside one 4 KB page
    function int unsigned pick_offset(bit unaligned_ok);
      int unsigned span;
      int unsigned base;
      span = beats() << size;
      case (burst)
        BURST_INCR: begin
          base = $urandom_range(0, (PAGE_BYTES - span) >> size) << size;
          if (unaligned_ok && size != 0 && $urandom_range(0, 3) == 0) begin
            base += $urandom_range(0, bytes_per_beat() - 1);
          end
        end
        BURST_WRAP: base = $urandom_range(0, (PAGE_BYTES >> size) - 1) << size;
        default: base = $urandom_range(0, (PAGE_BYTES >> size) - 1) << size;
      endcase
      return base;
    endfunction

    // Fill data and strobes; some beats carry partial or no strobes
    function void fill_data();
      wdata = new[beats()];
      wstrb = new[beats()];
      for (int k = 0; k < beats(); k++) begin
        int unsigned choice;
        wdata[k] = {$urandom(), $urandom()};
        choice = $urandom_range(0, 19);
        if (choice == 0) wstrb[k] = '0;
        else if (choice < 6) wstrb[k] = lanes(k) & 8'($urandom());
        else wstrb[k] = lanes(k);
      end
    endfunction

    function string describe();
      return $sformatf("%s src %0d dst %0d seq %0d id %0d addr %h len %0d size %0d burst %0d",
                       write ? "write" : "read", source, target, seq, id, addr, len, size, burst);
    endfunction
  endclass

  // Write as seen at a target port
  class landed_write;
    int        tile;
    bit [5:0]  id;
    addr_t     addr;
    bit [7:0]  len;
    bit [2:0]  size;
    bit [1:0]  burst;
    bit        lock;
    bit [3:0]  cache;
    bit [2:0]  prot;
    bit [3:0]  qos;
    bit [63:0] data[$];
    bit [7:0]  strb[$];
    longint    aw_cycle;
  endclass

  // Read as seen at a target port
  class landed_read;
    int       tile;
    bit [5:0] id;
    addr_t    addr;
    bit [7:0] len;
    bit [2:0] size;
    bit [1:0] burst;
    bit       lock;
    bit [3:0] cache;
    bit [2:0] prot;
    bit [3:0] qos;
    longint   ar_cycle;
  endclass

  typedef struct packed {
    bit [7:0]  source;
    bit [7:0]  target;
    bit [31:0] seq;
  } txn_key_t;

  // Reference model: fault map, reachability, shadow memory and predictions
  class top_model;
    // Circuit traffic above C_LINK, whose packets may end by the initiator's timeout
    bit circuit_overload;

    bit       tile_dead[NT];
    bit       link_dead_h[(MESH_X-1)*MESH_Y];
    bit       link_dead_v[MESH_X*(MESH_Y-1)];
    bit       link_killed_h[(MESH_X-1)*MESH_Y];
    bit       link_killed_v[MESH_X*(MESH_Y-1)];
    int       component[NT];
    bit [7:0] shadow[addr_t];
    bit       tainted_page[addr_t];
    int       write_busy[addr_t];
    int       read_busy[addr_t];
    bit       written_page[addr_t];
    int       fifo_next[NT];

    function new();
      clear_faults();
    endfunction

    function void clear_faults();
      foreach (tile_dead[t]) tile_dead[t] = 0;
      foreach (link_dead_h[i]) link_dead_h[i] = 0;
      foreach (link_dead_v[i]) link_dead_v[i] = 0;
      clear_kills();
    endfunction

    // Links killed in operation come back only with the mesh reset
    function void clear_kills();
      foreach (link_killed_h[i]) link_killed_h[i] = 0;
      foreach (link_killed_v[i]) link_killed_v[i] = 0;
      refresh();
    endfunction

    function void reset_fifo_counts();
      foreach (fifo_next[t]) fifo_next[t] = 1;
    endfunction

    // Live link between a tile and its neighbor in one direction (0 N, 1 E, 2 S, 3 W)
    function bit link_live(int tile, int direction);
      int x = tile_x(tile);
      int y = tile_y(tile);
      int nx = x;
      int ny = y;
      case (direction)
        0: ny = y - 1;
        1: nx = x + 1;
        2: ny = y + 1;
        default: nx = x - 1;
      endcase
      if (nx < 0 || ny < 0 || nx >= MESH_X || ny >= MESH_Y) return 0;
      if (tile_dead[tile] || tile_dead[tile_of(nx, ny)]) return 0;
      if (direction == 1) return !link_dead_h[y * (MESH_X - 1) + x] && !link_killed_h[y * (MESH_X - 1) + x];
      if (direction == 3) return !link_dead_h[y * (MESH_X - 1) + nx] && !link_killed_h[y * (MESH_X - 1) + nx];
      if (direction == 2) return !link_dead_v[y * MESH_X + x] && !link_killed_v[y * MESH_X + x];
      return !link_dead_v[ny * MESH_X + x] && !link_killed_v[ny * MESH_X + x];
    endfunction

    // Neighbor in one direction, or -1 at the mesh edge
    function int neighbor_of(int tile, int direction);
      int nx = tile_x(tile) + (direction == 1) - (direction == 3);
      int ny = tile_y(tile) + (direction == 2) - (direction == 0);
      if (nx < 0 || ny < 0 || nx >= MESH_X || ny >= MESH_Y) return -1;
      return tile_of(nx, ny);
    endfunction

    function int distance(int from, int to);
      int dx = tile_x(from) - tile_x(to);
      int dy = tile_y(from) - tile_y(to);
      return (dx < 0 ? -dx : dx) + (dy < 0 ? -dy : dy);
    endfunction

    // XY direction from one tile toward another, or -1 when there
    function int xy_direction(int from, int to);
      if (tile_x(to) > tile_x(from)) return 1;
      if (tile_x(to) < tile_x(from)) return 3;
      if (tile_y(to) > tile_y(from)) return 2;
      if (tile_y(to) < tile_y(from)) return 0;
      return -1;
    endfunction

    // Mark or clear a link by its fuse or in operation, from either end
    function void set_link(int tile, int direction, bit dead, bit killed);
      int there = neighbor_of(tile, direction);
      int low = direction == 0 || direction == 3 ? there : tile;
      if (there < 0) return;
      if (direction == 1 || direction == 3) begin
        if (killed) link_killed_h[tile_y(low) * (MESH_X - 1) + tile_x(low)] = dead;
        else link_dead_h[tile_y(low) * (MESH_X - 1) + tile_x(low)] = dead;
      end else begin
        if (killed) link_killed_v[tile_y(low) * MESH_X + tile_x(low)] = dead;
        else link_dead_v[tile_y(low) * MESH_X + tile_x(low)] = dead;
      end
      refresh();
    endfunction

    // Label the connected parts over live links and live routers
    function void refresh();
      int queue[$];
      int label = 0;
      foreach (component[t]) component[t] = -1;
      for (int start = 0; start < NT; start++) begin
        if (tile_dead[start] || component[start] >= 0) continue;
        component[start] = label;
        queue.push_back(start);
        while (queue.size() != 0) begin
          int here = queue.pop_front();
          for (int direction = 0; direction < 4; direction++) begin
            int there = neighbor_of(here, direction);
            if (there < 0 || !link_live(here, direction) || component[there] >= 0) continue;
            component[there] = label;
            queue.push_back(there);
          end
        end
        label++;
      end
    endfunction

    // A path by any live links and routers, whatever the routing
    function bit connected(int source, int target);
      if (source < 0 || target < 0 || tile_dead[source] || tile_dead[target]) return 0;
      return component[source] == component[target];
    endfunction

    function bit mesh_connected();
      foreach (component[t]) if (!tile_dead[t] && component[t] != 0) return 0;
      return 1;
    endfunction

    // First router on the XY path whose XY port is dead, or the target
    function int switch_router(int source, int target);
      int here = source;
      while (here != target) begin
        int direction = xy_direction(here, target);
        if (!link_live(here, direction)) return here;
        here = neighbor_of(here, direction);
      end
      return target;
    endfunction

    // Fewest non-productive hops a probe from the switch router needs, 0 also
    // on a live XY path, -1 when the target cannot be reached
    function int detour_need(int source, int target);
      int start;
      int cost[NT];
      int queue[$];
      if (!connected(source, target)) return -1;
      start = switch_router(source, target);
      if (start == target) return 0;
      foreach (cost[t]) cost[t] = NT * 4;
      cost[start] = 0;
      queue.push_back(start);
      while (queue.size() != 0) begin
        int here = queue.pop_front();
        for (int direction = 0; direction < 4; direction++) begin
          int there = neighbor_of(here, direction);
          int step;
          if (there < 0 || !link_live(here, direction)) continue;
          step = distance(there, target) < distance(here, target) ? 0 : 1;
          if (cost[here] + step >= cost[there]) continue;
          cost[there] = cost[here] + step;
          if (step == 0) queue.push_front(there);
          else queue.push_back(there);
        end
      end
      return cost[target];
    endfunction

    // XY path of the request or the response meets a fault
    function bit path_meets_fault(int source, int target);
      if (source < 0 || target < 0) return 0;
      if (!connected(source, target)) return 1;
      return switch_router(source, target) != target || switch_router(target, source) != source;
    endfunction

    // Largest detour need over every connected pair
    function int worst_detour();
      int worst = 0;
      for (int source = 0; source < NT; source++) begin
        for (int target = 0; target < NT; target++) begin
          int need = detour_need(source, target);
          if (need > worst) worst = need;
        end
      end
      return worst;
    endfunction

    function string describe_faults();
      string text = "";
      foreach (tile_dead[t]) if (tile_dead[t]) text = {text, $sformatf(" tile %0d fused off;", t)};
      for (int t = 0; t < NT; t++) begin
        for (int direction = 1; direction <= 2; direction++) begin
          int there = neighbor_of(t, direction);
          if (there < 0 || tile_dead[t] || tile_dead[there] || link_live(t, direction)) continue;
          text = {text, $sformatf(" link %0d-%0d;", t, there)};
        end
      end
      return text == "" ? " none" : text;
    endfunction

    // XY path over live links; detours around faults are not modelled yet
    function bit xy_reachable(int source, int target);
      int x = tile_x(source);
      int y = tile_y(source);
      if (tile_dead[source] || tile_dead[target]) return 0;
      while (x != tile_x(target)) begin
        int step = tile_x(target) > x ? 1 : 3;
        if (!link_live(tile_of(x, y), step)) return 0;
        x += step == 1 ? 1 : -1;
      end
      while (y != tile_y(target)) begin
        int step = tile_y(target) > y ? 2 : 0;
        if (!link_live(tile_of(x, y), step)) return 0;
        y += step == 2 ? 1 : -1;
      end
      return 1;
    endfunction

    // A request and its response both need a path
    function bit round_trip(int source, int target);
      return xy_reachable(source, target) && xy_reachable(target, source);
    endfunction

    function bit [7:0] memory_byte(addr_t addr);
      if (shadow.exists(addr)) return shadow[addr];
      return pattern_byte(addr);
    endfunction

    function addr_t page_of(addr_t addr);
      return addr & ~addr_t'(PAGE_BYTES - 32'd1);
    endfunction

    function bit page_tainted(addr_t addr);
      return tainted_page.exists(page_of(addr));
    endfunction

    function void taint(axi_txn txn);
      for (int k = 0; k < txn.beats(); k++) tainted_page[page_of(txn.beat_addr(k))] = 1;
    endfunction

    // Writes that never landed by now never will, once the network has drained
    function void settle();
      tainted_page.delete();
    endfunction

    // Pages with a request in flight
    function bit page_free_for_write(addr_t page);
      return !(write_busy.exists(page) && write_busy[page] != 0) &&
          !(read_busy.exists(page) && read_busy[page] != 0) && !page_tainted(page);
    endfunction

    function bit page_free_for_read(addr_t page);
      return !(write_busy.exists(page) && write_busy[page] != 0) && !page_tainted(page);
    endfunction

    function void claim_page(axi_txn txn);
      addr_t page = page_of(txn.addr);
      if (txn.target < 0) return;
      if (txn.write) begin
        if (!write_busy.exists(page)) write_busy[page] = 0;
        write_busy[page]++;
        written_page[page] = 1;
      end else begin
        if (!read_busy.exists(page)) read_busy[page] = 0;
        read_busy[page]++;
      end
    endfunction

    function void release_page(axi_txn txn);
      addr_t page = page_of(txn.addr);
      if (txn.target < 0) return;
      if (txn.write && write_busy.exists(page)) write_busy[page]--;
      if (!txn.write && read_busy.exists(page)) read_busy[page]--;
    endfunction

    // Predict the outcome of a transaction when it is queued
    function void predict(axi_txn txn);
      int beats = txn.beats();
      area_e area = area_of(txn.addr);
      txn.target = decode_tile(txn.addr);
      txn.expected_resp = new[txn.write ? 1 : beats];
      txn.expected_data = new[txn.write ? 0 : beats];
      txn.expected_mask = new[txn.write ? 0 : beats];
      foreach (txn.expected_resp[k]) txn.expected_resp[k] = OKAY;
      txn.expect_land = 0;
      txn.timeout_expected = 0;
      txn.unreachable = 0;
      txn.over_capacity = 0;

      // Answer at the source NI
      if (tile_dead[txn.source] || txn.target < 0) begin
        foreach (txn.expected_resp[k]) txn.expected_resp[k] = DECERR;
        txn.normal_resp = txn.expected_resp;
        return;
      end
      txn.expect_land = 1;
      predict_target(txn);
      txn.normal_resp = txn.expected_resp;

      // Answer at the switch router by an error notice
      if (!connected(txn.source, txn.target)) begin
        foreach (txn.expected_resp[k]) txn.expected_resp[k] = DECERR;
        txn.expect_land = 0;
        txn.timeout_expected = 0;
        txn.unreachable = 1;
        return;
      end

      // Mark circuit traffic offered above the recovery VC capacity
      txn.over_capacity = circuit_overload && path_meets_fault(txn.source, txn.target);
    endfunction

    // Response and data of the target slave
    function void predict_target(axi_txn txn);
      int beats = txn.beats();
      area_e area = area_of(txn.addr);
      bit counted = connected(txn.source, txn.target);
      if (area == AREA_SILENT) begin
        foreach (txn.expected_resp[k]) txn.expected_resp[k] = SLVERR;
        txn.timeout_expected = 1;
        return;
      end
      if (area == AREA_SLVERR || area == AREA_DECERR) begin
        bit [1:0] error = area == AREA_SLVERR ? SLVERR : DECERR;
        for (int k = 0; k < beats; k++) begin
          if (txn.beat_addr(k)[ERROR_BIT]) begin
            if (txn.write) txn.expected_resp[0] = error;
            else txn.expected_resp[k] = error;
          end
        end
      end
      if (txn.write) return;

      // Predict the active lanes of every beat
      for (int k = 0; k < beats; k++) begin
        addr_t base = txn.beat_addr(k) & ~addr_t'(BUS_MASK);
        txn.expected_mask[k] = txn.lanes(k);
        txn.expected_data[k] = '0;
        if (area == AREA_FIFO) begin
          txn.expected_data[k] = 64'(fifo_next[txn.target]);
          if (counted) fifo_next[txn.target]++;
          txn.expected_mask[k] = 8'hFF;
          txn.fifo_read = 1;
        end else begin
          for (int lane = 0; lane < BUS_BYTES; lane++) begin
            txn.expected_data[k][lane*8+:8] = memory_byte(base + addr_t'(lane));
          end
        end
      end
    endfunction

    // Record a checked write in the shadow memory
    function void apply_write(axi_txn txn, landed_write seen);
      for (int k = 0; k < txn.beats(); k++) begin
        addr_t base = txn.beat_addr(k) & ~addr_t'(BUS_MASK);
        for (int lane = 0; lane < BUS_BYTES; lane++) begin
          if (seen.strb[k][lane]) shadow[base+addr_t'(lane)] = txn.wdata[k][lane*8+:8];
        end
      end
    endfunction
  endclass

  // Scoreboard keyed by source, destination and sequence number
  class top_scoreboard;
    top_model      model;
    axi_txn        by_key[txn_key_t];
    axi_txn        write_order[NT][256][$];
    axi_txn        read_order[NT][256][$];
    axi_txn        to_target[NT][NT][$];
    axi_txn        source_writes[NT][256][$];
    axi_txn        r_current[NT];
    int            r_beat[NT];
    int            next_seq[NT];
    int            in_flight[NT];
    bit            target_reset_window[NT];
    bit            mesh_reset_window;
    longint        cut_until = -1;
    int            cut_marked;
    int            errors;
    int            completed;
    int            accepted;
    int            abandoned;
    int            landed;
    int            resp_count[4];
    longint        last_progress;

    // Transactions open at each initiator port, from the AW or AR handshake to the B or last R handshake
    int            open_count[NT];
    int            open_most[NT];
    axi_txn        open_last[NT];

    // Completed transactions by shape and outcome
    covergroup completion_cover with function sample(bit write, bit [1:0] burst, bit [2:0] size, bit [7:0] len,
                                                     bit [1:0] resp, bit reset_hit, bit to_self);
      direction: coverpoint write;
      burst_type: coverpoint burst {bins fixed = {BURST_FIXED}; bins incr = {BURST_INCR}; bins wrap = {BURST_WRAP};}
      beat_size: coverpoint size {bins bytes[] = {[0 : 3]};}
      length: coverpoint len {
        bins single = {0};
        bins short_burst = {[1 : 15]};
        bins medium_burst = {[16 : 63]};
        bins long_burst = {[64 : 254]};
        bins longest = {255};
      }
      response: coverpoint resp {bins okay = {OKAY}; bins slverr = {SLVERR}; bins decerr = {DECERR};}
      reset: coverpoint reset_hit;
      local_target: coverpoint to_self;
      shape: cross direction, burst_type, beat_size;
      outcome: cross direction, response;
    endgroup

    function new(top_model model);
      this.model = model;
      last_progress = 0;
      completion_cover = new();
    endfunction

    function void fail(string text);
      errors++;
      $error("[%0d] %s", tb_clock::mesh_cycle, text);
    endfunction

    function txn_key_t key_of(axi_txn txn);
      txn_key_t key;
      key.source = 8'(txn.source);
      key.target = txn.target < 0 ? 8'hFF : 8'(txn.target);
      key.seq = 32'(txn.seq);
      return key;
    endfunction

    // Number a transaction and predict it
    function void queued(axi_txn txn);
      txn.seq = next_seq[txn.source]++;
      txn.queued_cycle = tb_clock::mesh_cycle;
      model.predict(txn);
      model.claim_page(txn);
      in_flight[txn.source]++;
    endfunction

    // Queued but dropped by a tile reset before its handshake
    function void dropped(axi_txn txn);
      model.release_page(txn);
      in_flight[txn.source]--;
    endfunction

    // Request handshake at the initiator port
    function void request_accepted(axi_txn txn);
      txn.accepted = 1;
      txn.accept_cycle = tb_clock::mesh_cycle;
      if (mesh_reset_window) txn.reset_hit = 1;
      if (txn.target >= 0 && target_reset_window[txn.target]) txn.reset_hit = 1;
      if (tb_clock::mesh_cycle <= cut_until) mark_cut(txn);
      by_key[key_of(txn)] = txn;
      if (txn.write) begin
        write_order[txn.source][txn.id].push_back(txn);
        source_writes[txn.source][txn.id].push_back(txn);
      end else begin
        read_order[txn.source][txn.id].push_back(txn);
      end
      if (txn.target >= 0) to_target[txn.source][txn.target].push_back(txn);
      accepted++;
      open_count[txn.source]++;
      open_last[txn.source] = txn;
    endfunction

    // Check the open count once every handshake of one tile clock edge is taken
    // A response handshake and a request handshake at the same edge leave the count unchanged.
    function void check_open(int tile);
      if (open_count[tile] > PORT_TAGS && open_count[tile] > open_most[tile]) begin
        fail($sformatf("tile %0d: %0d transactions open at s_axi, at most %0d, the last accepted %s", tile,
                       open_count[tile], PORT_TAGS, open_last[tile] == null ? "none" : open_last[tile].describe()));
      end
      if (open_count[tile] > open_most[tile]) open_most[tile] = open_count[tile];
    endfunction

    function int outstanding();
      return accepted - completed - abandoned;
    endfunction

    // Drop completed transactions from one source's list toward a target
    // Every landing searches that list from its start, so a run of many
    // thousand transactions to one target prunes it now and then.
    function void forget_completed(int source, int target);
      axi_txn kept[$];
      for (int i = 0; i < to_target[source][target].size(); i++) begin
        if (!to_target[source][target][i].done) kept.push_back(to_target[source][target][i]);
      end
      to_target[source][target] = kept;
    endfunction

    // Response allowed for one beat or one B
    // A transaction that a link death can cut may end with SLVERR, with
    // DECERR once its target is cut off, or as if nothing had happened.
    function bit resp_allowed(axi_txn txn, int k, bit [1:0] resp, bit uniform);
      if (resp == txn.expected_resp[k]) return 1;
      if ((txn.reset_hit || txn.cut_hit) && resp == SLVERR && uniform) return 1;
      if (txn.cut_hit && resp == txn.normal_resp[k]) return 1;
      if (txn.cut_hit && resp == DECERR && !model.connected(txn.source, txn.target)) return 1;
      if (txn.unreachable && !txn.decerr_required && resp == SLVERR && uniform) return 1;
      if (txn.over_capacity && resp == SLVERR && uniform) return 1;
      return 0;
    endfunction

    // Transactions whose path meets a fault when a link dies
    function void mark_cut(axi_txn txn);
      if (txn.cut_hit || txn.done || txn.abandoned || txn.target < 0 || model.tile_dead[txn.source]) return;
      if (!model.path_meets_fault(txn.source, txn.target)) return;
      txn.cut_hit = 1;
      cut_marked++;
    endfunction

    function void mark_cut_outstanding();
      foreach (by_key[key]) mark_cut(by_key[key]);
    endfunction

    // An unreachable target answers SLVERR only by the NI timeout
    function void check_unreachable(axi_txn txn, bit [1:0] resp);
      longint answered = txn.write ? tb_clock::mesh_cycle : txn.first_beat_cycle;
      if (!txn.unreachable || txn.cut_hit || resp != SLVERR) return;
      if (answered - txn.accept_cycle + 8 < longint'(ni_timeout)) begin
        fail($sformatf("%s to an unreachable tile answered SLVERR after %0d mesh cycles, before NI_TIMEOUT %0d",
                       txn.describe(), answered - txn.accept_cycle, ni_timeout));
      end
    endfunction

    // Circuit traffic above capacity answers SLVERR only by the NI timeout
    int over_capacity_timeouts;

    function void check_over_capacity(axi_txn txn, bit [1:0] resp);
      longint answered = txn.write ? tb_clock::mesh_cycle : txn.first_beat_cycle;
      if (!txn.over_capacity || resp != SLVERR || txn.reset_hit || txn.cut_hit) return;
      over_capacity_timeouts++;
      if (answered - txn.accept_cycle + 8 < longint'(ni_timeout)) begin
        fail($sformatf("%s around the faults answered SLVERR after %0d mesh cycles, before NI_TIMEOUT %0d",
                       txn.describe(), answered - txn.accept_cycle, ni_timeout));
      end
    endfunction

    // Every beat of an error burst carries one response
    function void check_uniform(int tile, axi_txn txn);
      bit normal = !txn.unreachable;
      if (!(txn.cut_hit || txn.unreachable || txn.over_capacity)) return;
      foreach (txn.got_resp[b]) if (txn.got_resp[b] != txn.normal_resp[b]) normal = 0;
      if (normal) return;
      foreach (txn.got_resp[b]) begin
        if (txn.got_resp[b] != txn.got_resp[0]) begin
          fail($sformatf("tile %0d: mixed %s burst for %s", tile, resp_name(txn.got_resp[0]), txn.describe()));
          break;
        end
      end
    endfunction

    function void finish(axi_txn txn);
      model.release_page(txn);
      in_flight[txn.source]--;
      open_count[txn.source]--;
      txn.done = 1;
      txn.response_cycle = tb_clock::mesh_cycle;
      txn.resolved_cycle = tb_clock::mesh_cycle;
      completed++;
      last_progress = tb_clock::mesh_cycle;
      if (txn.got_resp.size() > 0) begin
        bit [1:0] resp = txn.got_resp[txn.got_resp.size()-1];
        resp_count[resp]++;
        completion_cover.sample(txn.write, txn.burst, txn.size, txn.len, resp, txn.reset_hit,
                                txn.source == txn.target);
      end
    endfunction

    // Write response at the initiator port
    function void got_b(int tile, bit [7:0] id, bit [1:0] resp);
      axi_txn txn;
      if (write_order[tile][id].size() == 0) begin
        fail($sformatf("tile %0d: B id %0d %s with no write outstanding on that ID", tile, id,
                       resp_name(resp)));
        return;
      end
      txn = write_order[tile][id].pop_front();
      txn.got_resp = new[1];
      txn.got_resp[0] = resp;
      if (txn.w_beats_sent != txn.beats()) begin
        fail($sformatf("tile %0d: B before the last W beat of %s", tile, txn.describe()));
      end
      if (!resp_allowed(txn, 0, resp, 1)) begin
        fail($sformatf("tile %0d: %s answered %s, expected %s%s", tile, txn.describe(),
                       resp_name(resp), resp_name(txn.expected_resp[0]),
                       txn.reset_hit ? " or SLVERR" : ""));
      end
      if (txn.timeout_expected) check_timeout_window(txn);
      check_unreachable(txn, resp);
      check_over_capacity(txn, resp);
      if (resp != OKAY && (txn.expect_land || txn.cut_hit) && txn.land_count == 0) model.taint(txn);
      finish(txn);
    endfunction

    // Read beat at the initiator port; beats of a burst must be contiguous
    function void got_r(int tile, bit [7:0] id, bit [63:0] data, bit [1:0] resp, bit last);
      axi_txn txn;
      int k;
      if (r_current[tile] == null) begin
        if (read_order[tile][id].size() == 0) begin
          fail($sformatf("tile %0d: R id %0d with no read outstanding on that ID", tile, id));
          return;
        end
        r_current[tile] = read_order[tile][id].pop_front();
        r_beat[tile] = 0;
        r_current[tile].got_resp = new[r_current[tile].beats()];
      end
      txn = r_current[tile];
      k = r_beat[tile];
      if (id != txn.id) begin
        fail($sformatf("tile %0d: R id %0d inside the burst of %s", tile, id, txn.describe()));
        return;
      end
      if (k >= txn.beats()) begin
        fail($sformatf("tile %0d: extra R beat for %s", tile, txn.describe()));
        return;
      end
      txn.got_resp[k] = resp;
      if (txn.got_data.size() != txn.beats()) txn.got_data = new[txn.beats()];
      txn.got_data[k] = data;
      if (k == 0) txn.first_beat_cycle = tb_clock::mesh_cycle;
      if (last != (k == txn.beats() - 1)) begin
        fail($sformatf("tile %0d: RLAST %0d on beat %0d of %s", tile, last, k, txn.describe()));
      end
      if (!resp_allowed(txn, k, resp, 1)) begin
        fail($sformatf("tile %0d: beat %0d of %s answered %s, expected %s", tile, k, txn.describe(),
                       resp_name(resp), resp_name(txn.expected_resp[k])));
      end else if (resp == OKAY || resp == EXOKAY) begin
        bit [63:0] mask;
        for (int lane = 0; lane < BUS_BYTES; lane++) mask[lane*8+:8] = {8{txn.expected_mask[k][lane]}};
        if (model.page_tainted(txn.beat_addr(k)) && !txn.fifo_read) mask = '0;
        if ((data & mask) != (txn.expected_data[k] & mask)) begin
          fail($sformatf("tile %0d: beat %0d of %s returned %h, expected %h (lanes %b)", tile, k,
                         txn.describe(), data, txn.expected_data[k], txn.expected_mask[k]));
        end
      end
      r_beat[tile]++;
      if (last || r_beat[tile] == txn.beats()) begin
        if (txn.reset_hit && txn.got_resp[0] == SLVERR && txn.expected_resp[0] != SLVERR) begin
          foreach (txn.got_resp[b]) begin
            if (txn.got_resp[b] != SLVERR) fail($sformatf("tile %0d: mixed SLVERR burst for %s", tile, txn.describe()));
          end
        end
        if (!txn.reset_hit) check_uniform(tile, txn);
        check_unreachable(txn, txn.got_resp[0]);
        check_over_capacity(txn, txn.got_resp[0]);
        if (txn.timeout_expected) check_timeout_window(txn);
        finish(txn);
        r_current[tile] = null;
      end
    endfunction

    // A timed-out tag answers after NI_TIMEOUT mesh cycles
    int unsigned ni_timeout = 4096;
    int unsigned timeout_slack = 150;

    function void check_timeout_window(axi_txn txn);
      longint answered = txn.write ? tb_clock::mesh_cycle : txn.first_beat_cycle;
      longint waited = answered - txn.accept_cycle;
      if (waited + 8 < longint'(ni_timeout)) begin
        fail($sformatf("%s timed out after %0d mesh cycles, NI_TIMEOUT is %0d", txn.describe(), waited,
                       ni_timeout));
      end else if (waited > longint'(ni_timeout + timeout_slack)) begin
        fail($sformatf("%s timed out after %0d mesh cycles, NI_TIMEOUT is %0d", txn.describe(), waited,
                       ni_timeout));
      end
    endfunction

    // Initiator tile reset: its accepted transactions get no response
    function void source_reset(int tile);
      for (int id = 0; id < 256; id++) begin
        for (int i = 0; i < write_order[tile][id].size(); i++) abandon(write_order[tile][id][i]);
        for (int i = 0; i < read_order[tile][id].size(); i++) abandon(read_order[tile][id][i]);
        write_order[tile][id].delete();
        read_order[tile][id].delete();
      end
      if (r_current[tile] != null) abandon(r_current[tile]);
      r_current[tile] = null;
    endfunction

    function void abandon(axi_txn txn);
      if (txn.done || txn.abandoned) return;
      txn.abandoned = 1;
      txn.resolved_cycle = tb_clock::mesh_cycle;
      abandoned++;
      model.release_page(txn);
      in_flight[txn.source]--;
      if (txn.accepted) open_count[txn.source]--;
      if (txn.write && txn.w_beats_sent != txn.beats()) txn.expect_land = 0;
      if (txn.write && txn.land_count == 0) model.taint(txn);
    endfunction

    // Mark the transactions that a reset may complete with SLVERR
    function void mark_reset_hit(int source, int target);
      foreach (by_key[key]) begin
        axi_txn txn = by_key[key];
        if (txn.done || txn.abandoned) continue;
        if (source >= 0 && txn.source != source) continue;
        if (target >= 0 && txn.target != target) continue;
        txn.reset_hit = 1;
      end
    endfunction

    // Same request fields at the target, as the AXI rules require
    function bit same_fields(axi_txn txn, addr_t addr, bit [7:0] len, bit [2:0] size, bit [1:0] burst,
                             bit lock, bit [3:0] cache, bit [2:0] prot, bit [3:0] qos);
      return txn.addr == addr && txn.len == len && txn.size == size && txn.burst == burst &&
          txn.lock == lock && txn.cache == cache && txn.prot == prot && txn.qos == qos;
    endfunction

    function bit write_data_matches(axi_txn txn, landed_write seen, output string why);
      for (int k = 0; k < txn.beats(); k++) begin
        bit [63:0] mask;
        if (seen.strb[k] != txn.wstrb[k]) begin
          why = $sformatf("beat %0d WSTRB %b, expected %b", k, seen.strb[k], txn.wstrb[k]);
          return 0;
        end
        for (int lane = 0; lane < BUS_BYTES; lane++) mask[lane*8+:8] = {8{txn.wstrb[k][lane]}};
        if ((seen.data[k] & mask) != (txn.wdata[k] & mask)) begin
          why = $sformatf("beat %0d WDATA %h, expected %h", k, seen.data[k] & mask, txn.wdata[k] & mask);
          return 0;
        end
      end
      why = "";
      return 1;
    endfunction

    // Write performed at a target port
    function axi_txn write_landed(landed_write seen);
      int source = owner_of(seen.addr);
      axi_txn match;
      string why;
      string first_why;
      if (decode_tile(seen.addr) != seen.tile) begin
        fail($sformatf("tile %0d: write to %h reached the wrong target", seen.tile, seen.addr));
        return null;
      end
      first_why = "";
      for (int i = 0; i < to_target[source][seen.tile].size(); i++) begin
        axi_txn txn = to_target[source][seen.tile][i];
        if (!txn.write || txn.land_count != 0 || !(txn.expect_land || txn.cut_hit)) continue;
        if (!same_fields(txn, seen.addr, seen.len, seen.size, seen.burst, seen.lock, seen.cache, seen.prot,
                         seen.qos))
          continue;
        if (write_data_matches(txn, seen, why)) begin
          match = txn;
          break;
        end
        if (first_why == "") first_why = $sformatf("%s: %s", txn.describe(), why);
      end
      if (match == null) begin
        fail($sformatf("tile %0d: write addr %h len %0d size %0d burst %0d qos %0d matches no expected write%s",
                       seen.tile, seen.addr, seen.len, seen.size, seen.burst, seen.qos,
                       first_why == "" ? "" : {", closest ", first_why}));
        return null;
      end
      match.land_count++;
      match.land_cycle = seen.aw_cycle;
      landed++;
      last_progress = tb_clock::mesh_cycle;
      check_write_order(match);
      model.apply_write(match, seen);
      return match;
    endfunction

    // Write ordering as seen at the target
    function void check_write_order(axi_txn txn);
      // Check that the earlier write with this AWID has finished at the target
      for (int i = 0; i < source_writes[txn.source][txn.id].size(); i++) begin
        axi_txn earlier = source_writes[txn.source][txn.id][i];
        if (earlier == txn) break;
        if (earlier.abandoned || earlier.target < 0 || earlier.cut_hit) continue;
        if (earlier.land_count == 0 && !earlier.done && earlier.expect_land) begin
          fail($sformatf("%s reached its target before the earlier %s", txn.describe(), earlier.describe()));
        end else if (earlier.land_count != 0 && earlier.target_b_cycle < 0 && !earlier.done) begin
          fail($sformatf("%s reached its target before the B of the earlier %s", txn.describe(),
                         earlier.describe()));
        end
      end

      // Check that an older finished or abandoned write from this NI lands first
      for (int i = 0; i < to_target[txn.source][txn.target].size(); i++) begin
        axi_txn newer = to_target[txn.source][txn.target][i];
        if (newer == txn || !newer.write || newer.land_count == 0) continue;
        if (txn.resolved_cycle < 0) continue;
        if (newer.accept_cycle > txn.resolved_cycle) begin
          fail($sformatf("old %s landed at cycle %0d after the newer %s landed at cycle %0d",
                         txn.describe(), txn.land_cycle, newer.describe(), newer.land_cycle));
        end
      end
    endfunction

    // Read issued at a target port
    function axi_txn read_landed(landed_read seen);
      int source = owner_of(seen.addr);
      axi_txn match;
      if (decode_tile(seen.addr) != seen.tile) begin
        fail($sformatf("tile %0d: read of %h reached the wrong target", seen.tile, seen.addr));
        return null;
      end
      for (int i = 0; i < to_target[source][seen.tile].size(); i++) begin
        axi_txn txn = to_target[source][seen.tile][i];
        if (txn.write || txn.land_count != 0 || !(txn.expect_land || txn.cut_hit)) continue;
        if (!same_fields(txn, seen.addr, seen.len, seen.size, seen.burst, seen.lock, seen.cache, seen.prot,
                         seen.qos))
          continue;
        match = txn;
        break;
      end
      if (match == null) begin
        fail($sformatf("tile %0d: read addr %h len %0d size %0d burst %0d matches no expected read",
                       seen.tile, seen.addr, seen.len, seen.size, seen.burst));
        return null;
      end
      match.land_count++;
      match.land_cycle = seen.ar_cycle;
      landed++;
      last_progress = tb_clock::mesh_cycle;

      // Check that reads with one ARID reach one tile in issue order
      for (int i = 0; i < to_target[match.source][match.target].size(); i++) begin
        axi_txn earlier = to_target[match.source][match.target][i];
        if (earlier == match) break;
        if (earlier.write || earlier.id != match.id || earlier.abandoned || earlier.reset_hit || earlier.cut_hit) continue;
        if (earlier.land_count == 0 && earlier.expect_land && !earlier.done) begin
          fail($sformatf("%s reached its target before the earlier %s", match.describe(), earlier.describe()));
        end
      end
      return match;
    endfunction

    // End of test: every response seen, every expected landing exactly once
    function void final_check();
      int missing = 0;
      foreach (by_key[key]) begin
        axi_txn txn = by_key[key];
        if (!txn.done && !txn.abandoned) begin
          if (missing < 10) fail($sformatf("no response for %s", txn.describe()));
          missing++;
          continue;
        end
        if (txn.done && txn.expect_land && !txn.reset_hit && !txn.cut_hit && !txn.abandoned && txn.land_count == 0 &&
            !(txn.over_capacity && txn.got_resp.size() > 0 && txn.got_resp[0] == SLVERR)) begin
          fail($sformatf("%s completed but never reached its target", txn.describe()));
        end
        if (!txn.expect_land && txn.land_count != 0 && !txn.reset_hit && !txn.cut_hit) begin
          fail($sformatf("%s reached its target although it should not", txn.describe()));
        end
      end
      if (missing > 10) fail($sformatf("%0d transactions without a response", missing));
    endfunction

    function string summary();
      return $sformatf("%0d accepted, %0d completed (OKAY %0d, EXOKAY %0d, SLVERR %0d, DECERR %0d), %0d abandoned, %0d landed",
                       accepted, completed, resp_count[0], resp_count[1], resp_count[2], resp_count[3],
                       abandoned, landed);
    endfunction
  endclass

endpackage
