// Circuit testbench classes

package tb_circuit_pkg;
  import lnc_pkg::*;

  localparam int unsigned MAX_TILES = MESH_DIM_MAX * MESH_DIM_MAX;
  localparam int unsigned MAX_VCS = 2 * (VC_COUNT_MAX + VC_COUNT_MAX);
  localparam int CIRCUIT_TAGS = lnc_probe_pkg::CIRCUIT_TAGS;
  localparam int unsigned LINK_W_MAX = link_word_w(FLIT_W_MAX);
  localparam int unsigned ERROR_LIMIT = 30;

  // Circuit timing of the probe unit, in cycles at zero load
  // These are the figures of *Probe unit*, "Circuit timing".
  localparam int unsigned PROBE_LAUNCH_MAX = 11;
  localparam int unsigned PROBE_FORWARD_HOP_MAX = 6;
  localparam int unsigned ACK_HOP_MAX = 3;

  // Longest wait of a packet behind one switching packet of at most VC_DEPTH flits
  // The packet waits for the launch, the bind on the first hop (K forward
  // steps and K ACK steps) and the switching packet's flits.
  function automatic longint read_on_bound(int unsigned k, int unsigned length);
    return longint'(PROBE_LAUNCH_MAX) + longint'(k) * longint'(PROBE_FORWARD_HOP_MAX + ACK_HOP_MAX) +
        longint'(length);
  endfunction

  typedef logic [FLIT_W_MAX-1:0] word_t;
  typedef logic [LINK_W_MAX-1:0] link_word_t;

  typedef enum int {
    OUT_DELIVER,
    OUT_NOTICE,
    OUT_DROP,
    OUT_EITHER
  } outcome_e;

  typedef enum int {
    SEARCH_FOUND,
    SEARCH_NONE,
    SEARCH_UNSURE
  } search_e;

  typedef enum int {
    CUT_BOTH,
    CUT_ONE,
    CORRUPT_BOTH
  } cut_mode_e;

  // Hash payload words
  function automatic logic [31:0] mix32(logic [31:0] value);
    logic [31:0] hash;
    hash = value;
    hash = hash ^ (hash >> 16);
    hash = hash * 32'h7feb352d;
    hash = hash ^ (hash >> 15);
    hash = hash * 32'h846ca68b;
    hash = hash ^ (hash >> 16);
    return hash;
  endfunction

  function automatic int opposite(int index);
    return (index + 2) % 4;
  endfunction

  // Failure cases and progress
  class tb_circuit_log;
    static int errors = 0;
    static longint cycle = 0;
    static string test = "circuit";
    static int seed = 0;

    // Print one case: test, seed, cycle, what was expected and what was seen
    static function void fail(string what, string expected, string seen);
      errors++;
      $display("CASE test %s seed %0d cycle %0d: %s; expected %s; seen %s", test, seed, cycle,
               what, expected, seen);
      if (errors >= ERROR_LIMIT) begin
        $display("FAIL %s: stopping after %0d cases", test, errors);
        $fatal(1, "%s: %0d cases", test, errors);
      end
    endfunction

    static function void note(string text);
      $display("[%0d] %s: %s", cycle, test, text);
    endfunction
  endclass

  // Switch context timeline of every switched packet, taken from the probe units
  class tb_circuit_trace;
    typedef struct {
      longint arrive;
      longint peek;
      longint head;
      longint launch;
      longint last_launch;
      longint complete;
      longint recovery;
      longint free;
      int launches;
      int retries;
      int busy_retries;
    } times_t;

    // Context state codes of the probe unit
    localparam int STATE_IDLE = 0;
    localparam int STATE_PEEK = 1;
    localparam int STATE_HEAD = 2;
    localparam int STATE_COOL = 9;
    localparam int ACTION_SENT = 0;
    localparam int ACTION_COMPLETE = 2;
    localparam int ACTION_RETRY = 3;
    localparam int ACTION_RETRY_BUSY = 4;

    static times_t times[longint];
    static longint arrive[longint];
    static longint recovery[longint];
    static int context_state[int];
    static longint context_peek[int];
    static longint context_key[int];
    static int unsigned context_src[int];
    static ret_handle_t context_ret[int];

    static function void clear();
      times.delete();
      arrive.delete();
      recovery.delete();
      context_state.delete();
      context_peek.delete();
      context_key.delete();
      context_src.delete();
      context_ret.delete();
    endfunction

    // Switch context of a probe's launch tag
    static function int context_id(int tile, int switch_context);
      return tile * (1 << SWITCH_CONTEXT_W) + switch_context;
    endfunction

    static function longint key_of(int unsigned src, ret_handle_t ret);
      return longint'(src) * 4096 + longint'(ret);
    endfunction

    // Follow one switch context through one cycle
    static function void context_step(int id, int state, int unsigned src, ret_handle_t ret,
                                      bit act, int action);
      longint cycle = tb_circuit_log::cycle;
      int last = context_state.exists(id) ? context_state[id] : STATE_IDLE;
      longint key;
      context_state[id] = state;
      if (last == STATE_IDLE && state == STATE_PEEK) context_peek[id] = cycle;
      if (last == STATE_HEAD && state != STATE_HEAD) begin
        times_t entry = '{default: -1, launches: 0, retries: 0, busy_retries: 0};
        key = key_of(src, ret);
        entry.peek = context_peek.exists(id) ? context_peek[id] : cycle;
        entry.head = cycle;
        times[key] = entry;
        context_key[id] = key;
        context_src[id] = src;
        context_ret[id] = ret;
      end
      if (!context_key.exists(id) || !times.exists(context_key[id])) return;
      key = context_key[id];
      if (act && action == ACTION_SENT) begin
        if (times[key].launches == 0) times[key].launch = cycle;
        times[key].last_launch = cycle;
        times[key].launches++;
      end
      if (act && action == ACTION_COMPLETE) times[key].complete = cycle;
      if (act && action == ACTION_RETRY) times[key].retries++;
      if (act && action == ACTION_RETRY_BUSY) begin
        times[key].retries++;
        times[key].busy_retries++;
      end
      if (last != STATE_IDLE && state == STATE_IDLE) begin
        times[key].free = cycle;
        context_key.delete(id);
      end
    endfunction
  endclass

  // Repeatable traffic stream, independent of the simulator's thread seeds
  class tb_circuit_rng;
    logic [63:0] state;

    function new(longint seed);
      reseed(seed);
    endfunction

    function void reseed(longint seed);
      state = 64'h9e37_79b9_7f4a_7c15 ^ 64'(seed);
      if (state == 0) state = 1;
      void'(next());
    endfunction

    function logic [31:0] next();
      state = state ^ (state << 13);
      state = state ^ (state >> 7);
      state = state ^ (state << 17);
      return state[63:32];
    endfunction

    // Uniform in low to high, both included
    function int unsigned range(int unsigned low, int unsigned high);
      if (high <= low) return low;
      return low + next() % (high - low + 1);
    endfunction

    function bit chance(int unsigned per_million);
      return next() % 1_000_000 < per_million;
    endfunction
  endclass

  // Mesh, VC and route settings of one run
  class tb_circuit_config;
    int unsigned mesh_x;
    int unsigned mesh_y;
    int unsigned flit_w;
    int unsigned num_vc;
    int unsigned num_rvc;
    int unsigned depth_normal;
    int unsigned depth_recovery;
    mesh_cfg_t   route;

    function new(int unsigned mesh_x, int unsigned mesh_y, int unsigned flit_w, int unsigned num_vc,
                 int unsigned num_rvc, int unsigned depth_normal, int unsigned depth_recovery);
      this.mesh_x = mesh_x;
      this.mesh_y = mesh_y;
      this.flit_w = flit_w;
      this.num_vc = num_vc;
      this.num_rvc = num_rvc;
      this.depth_normal = depth_normal;
      this.depth_recovery = depth_recovery;
      route = MESH_CFG_RESET;
    endfunction

    function int unsigned tiles();
      return mesh_x * mesh_y;
    endfunction

    function int tile_at(int x, int y);
      if (x < 0 || y < 0 || x >= int'(mesh_x) || y >= int'(mesh_y)) return -1;
      return y * int'(mesh_x) + x;
    endfunction

    function coord_t coord(int unsigned tile);
      coord_t here;
      here.x = COORD_W'(tile % mesh_x);
      here.y = COORD_W'(tile / mesh_x);
      return here;
    endfunction

    function string name(int tile);
      coord_t here;
      if (tile < 0) return "(none)";
      here = coord(tile);
      return $sformatf("(%0d,%0d)", here.x, here.y);
    endfunction

    // Neighbor by mesh index (0 north, 1 east, 2 south, 3 west), or -1 at the edge
    function int neighbor(int tile, int index);
      int x = tile % int'(mesh_x);
      int y = tile / int'(mesh_x);
      case (index)
        0: return tile_at(x, y - 1);
        1: return tile_at(x + 1, y);
        2: return tile_at(x, y + 1);
        default: return tile_at(x - 1, y);
      endcase
    endfunction

    // Mesh index from tile a to its neighbor b, or -1
    function int index_toward(int a, int b);
      for (int m = 0; m < 4; m++) if (neighbor(a, m) == b && b >= 0) return m;
      return -1;
    endfunction

    function int unsigned hops(int unsigned a, int unsigned b);
      coord_t p = coord(a);
      coord_t q = coord(b);
      int dx = int'(p.x) - int'(q.x);
      int dy = int'(p.y) - int'(q.y);
      return (dx < 0 ? -dx : dx) + (dy < 0 ? -dy : dy);
    endfunction

    function int unsigned vcs();
      return NUM_CLASSES * (num_vc + num_rvc);
    endfunction

    function logic [VC_W-1:0] normal(logic mclass, int unsigned index);
      return normal_vc(mclass, index, num_vc, num_rvc);
    endfunction

    function bit is_recovery(logic [VC_W-1:0] vc);
      return vc_is_recovery(vc, num_vc, num_rvc);
    endfunction

    function bit is_normal(logic [VC_W-1:0] vc);
      return int'(vc) < int'(vcs()) && !is_recovery(vc);
    endfunction

    function logic class_of(logic [VC_W-1:0] vc);
      return vc_class(vc, num_vc, num_rvc);
    endfunction

    function int unsigned depth(logic [VC_W-1:0] vc);
      return vc_depth(vc, num_vc, num_rvc, depth_normal, depth_recovery);
    endfunction

    // Longest packet, a 256-beat write with strobes
    function int unsigned f_max();
      case (flit_w)
        64: return 515;
        128: return 258;
        512: return 38;
        default: return 87;
      endcase
    endfunction

    function longint b_decerr();
      return 8 * (mesh_x + mesh_y - 2) + 28 * longint'(route.probe_ttl) +
          2 * longint'(route.backoff_limit) + 16;
    endfunction

    function longint b_drain();
      return 4 * (mesh_x + mesh_y - 2) +
          longint'(route.probe_ttl) * (longint'(route.backoff_limit) + 12) + f_max();
    endfunction

    function string describe();
      string sizes = $sformatf("%0dx%0d FLIT_W %0d", mesh_x, mesh_y, flit_w);
      string vcs = $sformatf("NUM_VC %0d NUM_RVC %0d", num_vc, num_rvc);
      string limits = $sformatf(
          "K %0d PROBE_TTL %0d DETOUR_LIMIT %0d BACKOFF_LIMIT %0d",
          route.k_distance,
          route.probe_ttl,
          route.detour_limit,
          route.backoff_limit
      );
      return {sizes, " ", vcs, " ", limits};
    endfunction
  endclass

  // Fault map in force and the connectivity that the routing rules give
  class tb_circuit_faults;
    tb_circuit_config cfg;
    bit tile_dead[MAX_TILES];
    bit fused[MAX_TILES][4];
    bit killed[MAX_TILES][4];
    int order[$][4];

    function new(tb_circuit_config cfg);
      this.cfg = cfg;
      clear();
      make_orders();
    endfunction

    function void clear();
      for (int t = 0; t < MAX_TILES; t++) begin
        tile_dead[t] = 0;
        for (int m = 0; m < 4; m++) begin
          fused[t][m]  = 0;
          killed[t][m] = 0;
        end
      end
    endfunction

    // Every order of the four mesh indices, for the search bound
    function void make_orders();
      for (int a = 0; a < 4; a++) begin
        for (int b = 0; b < 4; b++) begin
          for (int c = 0; c < 4; c++) begin
            for (int d = 0; d < 4; d++) begin
              int item[4];
              if (a == b || a == c || a == d || b == c || b == d || c == d) continue;
              item = '{a, b, c, d};
              order.push_back(item);
            end
          end
        end
      end
    endfunction

    function void fuse_link(int tile, int index);
      int other = cfg.neighbor(tile, index);
      fused[tile][index] = 1;
      if (other >= 0) fused[other][opposite(index)] = 1;
    endfunction

    function void fuse_link_xy(int x0, int y0, int x1, int y1);
      int a = cfg.tile_at(x0, y0);
      int b = cfg.tile_at(x1, y1);
      int m = cfg.index_toward(a, b);
      if (a < 0 || m < 0) $fatal(1, "no link (%0d,%0d)-(%0d,%0d)", x0, y0, x1, y1);
      fuse_link(a, m);
    endfunction

    function void fuse_tile_xy(int x, int y);
      tile_dead[cfg.tile_at(x, y)] = 1;
    endfunction

    function void kill_link(int tile, int index);
      int other = cfg.neighbor(tile, index);
      killed[tile][index] = 1;
      if (other >= 0) killed[other][opposite(index)] = 1;
    endfunction

    function bit port_dead(int tile, int index);
      int other = cfg.neighbor(tile, index);
      if (other < 0 || tile_dead[tile] || tile_dead[other]) return 1;
      return fused[tile][index] || killed[tile][index];
    endfunction

    // Fuse inputs of one router
    function logic [3:0] fuse_link_dead(int tile);
      logic [3:0] dead;
      for (int m = 0; m < 4; m++) begin
        int other = cfg.neighbor(tile, m);
        dead[m] = other < 0 || fused[tile][m] || tile_dead[tile] || tile_dead[other];
      end
      return dead;
    endfunction

    function logic [3:0] fuse_neighbor_dead(int tile);
      logic [3:0] dead;
      for (int m = 0; m < 4; m++) begin
        int other = cfg.neighbor(tile, m);
        dead[m] = other < 0 || tile_dead[other];
      end
      return dead;
    endfunction

    function logic [3:0][3:0] fuse_neighbor_link_dead(int tile);
      logic [3:0][3:0] dead;
      for (int m = 0; m < 4; m++) begin
        int other = cfg.neighbor(tile, m);
        dead[m] = other < 0 ? 4'hf : fuse_link_dead(other);
      end
      return dead;
    endfunction

    function bit productive(int tile, int index, int dst);
      coord_t here = cfg.coord(tile);
      coord_t there = cfg.coord(dst);
      case (index)
        0: return there.y < here.y;
        1: return there.x > here.x;
        2: return there.y > here.y;
        default: return there.x < here.x;
      endcase
    endfunction

    // Router where a packet leaves XY routing, or -1 when its XY path is live
    function int switch_router(int src, int dst);
      int here = src;
      for (int step = 0; step < 64; step++) begin
        port_e port = xy_port(cfg.coord(here), cfg.coord(dst));
        int index;
        if (port == PORT_LOCAL) return -1;
        index = int'(mesh_index(port));
        if (port_dead(here, index)) return here;
        here = cfg.neighbor(here, index);
      end
      return here;
    endfunction

    // Fewest non-productive hops from a to b over live links and routers
    function int fewest_detours(int a, int b);
      int best[MAX_TILES];
      int queue[$];
      if (tile_dead[a] || tile_dead[b]) return -1;
      for (int t = 0; t < MAX_TILES; t++) best[t] = -1;
      best[a] = 0;
      queue.push_back(a);
      while (queue.size() != 0) begin
        int here = queue.pop_front();
        for (int m = 0; m < 4; m++) begin
          int there;
          int cost;
          if (port_dead(here, m)) continue;
          there = cfg.neighbor(here, m);
          cost  = best[here] + (productive(here, m, b) ? 0 : 1);
          if (best[there] >= 0 && best[there] <= cost) continue;
          best[there] = cost;
          if (productive(here, m, b)) queue.push_front(there);
          else queue.push_back(there);
        end
      end
      return best[b];
    endfunction

    // Depth-first search in one fixed port order, as a probe walks it; -1 once the TTL is spent
    function automatic int walk(int here, int came_in, int budget, int dst, int ttl, int item[4],
                                ref int steps, ref bit held[MAX_TILES*4]);
      if (here == dst) return 1;
      for (int group = 0; group < 2; group++) begin
        for (int i = 0; i < 4; i++) begin
          int m = item[i];
          int there;
          int result;
          bit forward = productive(here, m, dst);
          if ((group == 0) != forward) continue;
          if (group == 1 && (budget == 0 || m == came_in)) continue;
          if (port_dead(here, m) || held[here*4+m]) continue;
          there = cfg.neighbor(here, m);
          steps++;
          if (steps > ttl) return -1;
          held[here*4+m] = 1;
          result = walk(there, opposite(m), budget - group, dst, ttl, item, steps, held);
          if (result != 0) return result;
          held[here*4+m] = 0;
          steps++;
          if (steps > ttl) return -1;
        end
      end
      return 0;
    endfunction

    // Outcome of a search from the switch router under the detour limit and TTL
    function search_e search(int from, int dst);
      int detours = fewest_detours(from, dst);
      int limit = int'(cfg.route.detour_limit);
      int ttl = int'(cfg.route.probe_ttl);
      if (detours < 0 || detours > limit) return SEARCH_NONE;
      foreach (order[i]) begin
        bit held[MAX_TILES*4];
        int steps = 0;
        int result;
        foreach (held[h]) held[h] = 0;
        result = walk(from, -1, limit, dst, ttl - 2, order[i], steps, held);
        if (result != 1) return SEARCH_UNSURE;
      end
      return SEARCH_FOUND;
    endfunction

    // Whether a packet from src reaches dst
    function search_e reaches(int src, int dst);
      int from;
      if (tile_dead[dst]) return SEARCH_NONE;
      from = switch_router(src, dst);
      if (from < 0) return SEARCH_FOUND;
      return search(from, dst);
    endfunction

    // Predicted outcome of one packet
    function outcome_e outcome(int src, int dst, logic mclass);
      search_e forward = reaches(src, dst);
      search_e back;
      int from;
      if (forward == SEARCH_FOUND) return OUT_DELIVER;
      if (forward == SEARCH_UNSURE) return OUT_EITHER;
      if (mclass) return OUT_DROP;
      from = switch_router(src, dst);
      back = reaches(from, src);
      if (back == SEARCH_FOUND) return OUT_NOTICE;
      if (back == SEARCH_UNSURE) return OUT_EITHER;
      return OUT_DROP;
    endfunction

    // Plain connectivity over live links and routers
    function bit connected(int a, int b);
      bit seen[MAX_TILES];
      int queue[$];
      if (tile_dead[a] || tile_dead[b]) return 0;
      foreach (seen[t]) seen[t] = 0;
      seen[a] = 1;
      queue.push_back(a);
      while (queue.size() != 0) begin
        int here = queue.pop_front();
        if (here == b) return 1;
        for (int m = 0; m < 4; m++) begin
          int there = cfg.neighbor(here, m);
          if (port_dead(here, m) || seen[there]) continue;
          seen[there] = 1;
          queue.push_back(there);
        end
      end
      return 0;
    endfunction

    function string describe();
      string text = "";
      for (int t = 0; t < int'(cfg.tiles()); t++) begin
        if (tile_dead[t]) text = {text, " tile ", cfg.name(t)};
        for (int m = 1; m < 3; m++) begin
          int other = cfg.neighbor(t, m);
          if (other < 0) continue;
          if (fused[t][m]) text = {text, " link ", cfg.name(t), "-", cfg.name(other)};
          if (killed[t][m]) text = {text, " killed ", cfg.name(t), "-", cfg.name(other)};
        end
      end
      return text == "" ? " none" : text;
    endfunction
  endclass

  // One synthetic packet and what the model expects of it
  class tb_circuit_packet;
    int unsigned src;
    int unsigned dst;
    coord_t src_coord;
    coord_t dst_coord;
    logic mclass;
    logic qos;
    int unsigned length;
    int unsigned seq;
    logic [VC_W-1:0] vc;
    outcome_e expect_outcome;
    int switch_at = -1;
    bit at_risk = 0;
    longint created = -1;
    longint injected = -1;
    longint head_out = -1;
    longint tail_out = -1;
    longint notice_out = -1;
    int deliveries = 0;
    int notices = 0;
    bit poisoned = 0;
    logic [VC_W-1:0] eject_vc;

    function longint key();
      return longint'(src) * 65536 + longint'(seq);
    endfunction

    function ret_handle_t ret();
      ret_handle_t handle;
      handle.write = seq[10];
      handle.tag   = seq[9:4];
      handle.epoch = seq[3:0];
      return handle;
    endfunction

    function msg_e msg();
      if (mclass) return MSG_READ_RESP;
      return seq[0] ? MSG_WRITE_REQ : MSG_READ_REQ;
    endfunction

    function head_t head();
      head_t fields = '0;
      fields.dst = dst_coord;
      fields.src = src_coord;
      fields.mclass = mclass;
      fields.qos = qos;
      fields.la_port = xy_port(src_coord, dst_coord);
      fields.ptype = PKT_DATA;
      fields.ret = ret();
      fields.msg = msg();
      return fields;
    endfunction

    function flit_kind_e kind(int unsigned index);
      if (length == 1) return FLIT_SINGLE;
      if (index == 0) return FLIT_HEAD;
      if (index == length - 1) return FLIT_TAIL;
      return FLIT_BODY;
    endfunction

    // Fill the words above bit 63 from the packet and flit index
    function word_t upper(int unsigned index, int unsigned flit_w);
      word_t data = '0;
      logic [31:0] base = mix32({src_coord, dst_coord, seq[15:0]});
      for (int unsigned w = 2; w < flit_w / 32; w++) begin
        data[32*w+:32] = mix32(base ^ {index[7:0], 16'd0, w[7:0]});
      end
      return data;
    endfunction

    function logic [23:0] checksum(word_t data, int unsigned flit_w);
      logic [31:0] fold = mix32(data[63:32] ^ 32'(data[31:24]));
      for (int unsigned w = 2; w < flit_w / 32; w++) fold = fold ^ data[32*w+:32];
      return fold[23:0];
    endfunction

    // Head: routing header, then sequence and tiles in bits 95:64 and check words above.
    // Body: tiles, sequence, index and a checksum in bits 63:0, check words above.
    function word_t flit(int unsigned index, int unsigned flit_w);
      word_t data = upper(index, flit_w);
      if (index == 0) begin
        data[63:0] = head();
        if (flit_w >= 128) data[95:64] = {seq[15:0], src_coord, dst_coord};
      end else begin
        data[63:24] = {src_coord, dst_coord, seq[15:0], index[7:0]};
        data[23:0]  = checksum(data, flit_w);
      end
      return data;
    endfunction

    function string describe();
      string path = $sformatf(
          "packet (%0d,%0d)->(%0d,%0d) seq %0d",
          src_coord.x,
          src_coord.y,
          dst_coord.x,
          dst_coord.y,
          seq
      );
      return $sformatf("%s class %0d length %0d", path, mclass, length);
    endfunction
  endclass

  // Every packet of the run, with its deliveries and notices
  class tb_circuit_board;
    tb_circuit_config cfg;
    tb_circuit_packet by_ret[longint][$];
    bit reuse_handles = 0;
    tb_circuit_packet packets[$];
    longint injected = 0;
    longint delivered = 0;
    longint notices = 0;
    longint poisoned = 0;
    longint dropped_expected = 0;
    longint latency_sum = 0;
    longint latency_count = 0;
    longint decerr_worst = 0;
    longint window_start = 0;
    longint window_end = -1;

    function new(tb_circuit_config cfg);
      this.cfg = cfg;
    endfunction

    function longint ret_key(int unsigned src, ret_handle_t ret);
      return longint'(src) * 4096 + longint'(ret);
    endfunction

    function void add(tb_circuit_packet packet);
      longint key = ret_key(packet.src, packet.ret());
      tb_circuit_packet open_packet = find(packet.src, packet.ret());
      if (open_packet != null && !done(open_packet) && !reuse_handles) begin
        tb_circuit_log::fail("testbench reused a return handle", "a free handle",
                             open_packet.describe());
      end
      by_ret[key].push_back(packet);
      packets.push_back(packet);
      injected++;
      if (packet.expect_outcome == OUT_DROP) dropped_expected++;
    endfunction

    // Oldest unfinished packet of a handle, else its latest packet
    function tb_circuit_packet find(int unsigned src, ret_handle_t ret);
      longint key = ret_key(src, ret);
      if (!by_ret.exists(key) || by_ret[key].size() == 0) return null;
      foreach (by_ret[key][i]) if (!done(by_ret[key][i])) return by_ret[key][i];
      return by_ret[key][$];
    endfunction

    // Packet of a handle with a given sequence number, for heads that carry it
    function tb_circuit_packet find_seq(int unsigned src, ret_handle_t ret, logic [15:0] seq);
      longint key = ret_key(src, ret);
      if (!by_ret.exists(key)) return null;
      foreach (by_ret[key][i]) if (by_ret[key][i].seq[15:0] == seq) return by_ret[key][i];
      return null;
    endfunction

    // Handles stay taken until the end of the phase, so a late duplicate is still caught
    function bit done(tb_circuit_packet packet);
      case (packet.expect_outcome)
        OUT_DELIVER: return packet.tail_out >= 0 || (packet.at_risk && packet.notices != 0);
        OUT_NOTICE: return packet.notices != 0 || packet.tail_out >= 0;
        OUT_DROP: return 1;
        default: return packet.notices != 0 || packet.tail_out >= 0 || packet.mclass;
      endcase
    endfunction

    // Packets whose answer must still come, at-risk packets apart
    function int unsigned waiting(output int unsigned at_risk);
      int unsigned count = 0;
      at_risk = 0;
      foreach (packets[i]) begin
        if (packets[i].injected < 0 || done(packets[i])) continue;
        if (packets[i].at_risk) at_risk++;
        else count++;
      end
      return count;
    endfunction

    // Check every packet against the model at the end of a phase
    function void account(longint dropped_seen, longint notices_seen);
      longint drop_allowed = 0;
      longint drop_lost = 0;
      foreach (packets[i]) begin
        tb_circuit_packet packet = packets[i];
        string name = packet.describe();
        if (packet.injected < 0) continue;
        if (packet.deliveries > 1) begin
          tb_circuit_log::fail({name, " delivered more than once"}, "one delivery", $sformatf(
                               "%0d deliveries", packet.deliveries));
        end
        if (packet.notices > 1) begin
          tb_circuit_log::fail({name, " got more than one notice"}, "one notice", $sformatf(
                               "%0d notices", packet.notices));
        end
        if (packet.deliveries != 0 && packet.notices != 0) begin
          tb_circuit_log::fail({name, " delivered and answered by a notice"}, "one completion",
                               "a delivery and a notice");
        end
        if (packet.at_risk) begin
          if (packet.notices != 0) begin
            tb_circuit_log::fail({name, " cut by a link death got a notice"},
                                 "a poisoned delivery or nothing", "a DECERR notice");
          end
          continue;
        end
        case (packet.expect_outcome)
          OUT_DELIVER: begin
            if (packet.deliveries == 0) begin
              tb_circuit_log::fail({name, " never arrived"}, "one delivery", "none");
            end else if (packet.poisoned) begin
              tb_circuit_log::fail({name, " arrived poisoned"}, "an intact delivery",
                                   "poisoned flits");
            end
          end
          OUT_NOTICE: begin
            if (packet.notices == 0) begin
              tb_circuit_log::fail({name, " to an unreachable tile got no notice"},
                                   "one DECERR notice",
                                   packet.deliveries != 0 ? "a delivery" : "nothing");
            end
          end
          OUT_DROP: begin
            drop_allowed++;
            if (packet.deliveries != 0 || packet.notices != 0) begin
              tb_circuit_log::fail({name, " to an unreachable tile was answered"}, "a drop",
                                   packet.deliveries != 0 ? "a delivery" : "a notice");
            end
          end
          default: begin
            if (packet.mclass && packet.deliveries == 0) drop_allowed++;
            if (!packet.mclass && packet.deliveries == 0 && packet.notices == 0) begin
              tb_circuit_log::fail({name, " near the search limit got no answer"},
                                   "a delivery or a notice", "nothing");
            end
          end
        endcase
      end

      // Class 1 drops are only visible as router events
      if (dropped_seen > drop_allowed + at_risk_count()) begin
        tb_circuit_log::fail("more class 1 drops than the model allows", $sformatf(
                             "at most %0d", drop_allowed + at_risk_count()), $sformatf(
                             "%0d drop events", dropped_seen));
      end
      drop_lost = dropped_expected_count();
      if (dropped_seen < drop_lost) begin
        tb_circuit_log::fail("fewer class 1 drops than packets the model drops", $sformatf(
                             "at least %0d", drop_lost), $sformatf("%0d drop events", dropped_seen
                             ));
      end
      if (notices_seen != notices) begin
        tb_circuit_log::fail("DECERR notice events differ from notices delivered", $sformatf(
                             "%0d", notices), $sformatf("%0d events", notices_seen));
      end
    endfunction

    function longint unsure_count();
      longint count = 0;
      foreach (packets[i]) if (packets[i].expect_outcome == OUT_EITHER) count++;
      return count;
    endfunction

    function longint at_risk_count();
      longint count = 0;
      foreach (packets[i]) if (packets[i].at_risk) count++;
      return count;
    endfunction

    function longint dropped_expected_count();
      longint count = 0;
      foreach (packets[i]) begin
        if (!packets[i].at_risk && packets[i].injected >= 0 &&
            packets[i].expect_outcome == OUT_DROP)
          count++;
      end
      return count;
    endfunction

    function void clear();
      by_ret.delete();
      packets.delete();
      injected = 0;
      delivered = 0;
      notices = 0;
      poisoned = 0;
      dropped_expected = 0;
      latency_sum = 0;
      latency_count = 0;
      decerr_worst = 0;
    endfunction
  endclass

  // Traffic source at one local port
  class tb_circuit_source;
    tb_circuit_config cfg;
    virtual tb_circuit_if bus;
    tb_circuit_board board;
    int unsigned tile;
    tb_circuit_packet waiting[NUM_CLASSES][$];
    tb_circuit_packet active[MAX_VCS];
    int unsigned next_flit[MAX_VCS];
    int credits[MAX_VCS];
    int depth[MAX_VCS];
    int unsigned turn = 0;
    bit one_vc = 0;

    function new(tb_circuit_config cfg, virtual tb_circuit_if bus, tb_circuit_board board,
                 int unsigned tile);
      this.cfg   = cfg;
      this.bus   = bus;
      this.board = board;
      this.tile  = tile;
      reset();
    endfunction

    function void reset();
      for (int unsigned v = 0; v < MAX_VCS; v++) begin
        active[v] = null;
        next_flit[v] = 0;
        depth[v] = cfg.is_normal(VC_W'(v)) ? cfg.depth_normal : 0;
        credits[v] = depth[v];
      end
      waiting[0].delete();
      waiting[1].delete();
    endfunction

    function bit idle();
      for (int unsigned v = 0; v < MAX_VCS; v++) if (active[v] != null) return 0;
      return waiting[0].size() == 0 && waiting[1].size() == 0;
    endfunction

    function void take_credit();
      credit_msg_t msg = bus.inject_credit[tile];
      if (msg.op == CREDIT_NONE) return;
      if (!cfg.is_normal(msg.vc)) begin
        tb_circuit_log::fail($sformatf("tile %s inject credit", cfg.name(tile)),
                             "credits for normal VCs only", $sformatf(
                             "%s for VC %0d", msg.op.name(), msg.vc));
        return;
      end
      case (msg.op)
        CREDIT_RETURN: credits[msg.vc]++;
        CREDIT_SHRINK: depth[msg.vc]--;
        CREDIT_GROW: begin
          depth[msg.vc]++;
          credits[msg.vc]++;
        end
        default: ;
      endcase
      if (credits[msg.vc] > depth[msg.vc] || depth[msg.vc] < 0) begin
        tb_circuit_log::fail($sformatf("tile %s inject VC %0d credits", cfg.name(tile), msg.vc),
                             $sformatf("at most depth %0d", depth[msg.vc]), $sformatf(
                             "%0d after %s", credits[msg.vc], msg.op.name()));
      end
    endfunction

    function void drive(longint cycle);
      int chosen = -1;
      int unsigned index;
      tb_circuit_packet packet;
      flit_sb_t sb;

      // Start queued packets on idle VCs
      for (int c = 0; c < NUM_CLASSES; c++) begin
        for (int unsigned i = 0; i < (one_vc ? 1 : cfg.num_vc); i++) begin
          logic [VC_W-1:0] v = one_vc ? cfg.normal(1'(c), 0) : cfg.normal(1'(c), (turn + i) % cfg.num_vc);
          if (active[v] == null && waiting[c].size() != 0) begin
            active[v] = waiting[c].pop_front();
            active[v].vc = v;
            next_flit[v] = 0;
          end
        end
      end

      // Pick a VC with a flit and a credit
      for (int unsigned k = 0; k < cfg.vcs(); k++) begin
        int unsigned v = (turn + k) % cfg.vcs();
        if (active[v] != null && credits[v] > 0) begin
          chosen = v;
          break;
        end
      end
      if (chosen < 0) begin
        bus.inject_valid[tile] = 1'b0;
        bus.inject_sb[tile] = '0;
        bus.inject_data[tile] = '0;
        return;
      end
      turn = chosen + 1;

      // Send the next flit of its packet
      packet = active[chosen];
      index = next_flit[chosen];
      sb.kind = packet.kind(index);
      sb.vc = VC_W'(chosen);
      sb.poison = 1'b0;
      bus.inject_valid[tile] = 1'b1;
      bus.inject_sb[tile] = sb;
      bus.inject_data[tile] = packet.flit(index, cfg.flit_w);
      credits[chosen]--;
      if (index == 0) begin
        packet.injected = cycle;
        board.add(packet);
      end
      next_flit[chosen]++;
      if (next_flit[chosen] == packet.length) active[chosen] = null;
    endfunction
  endclass

  // Traffic sink at one local port, with ejection buffers for every VC
  class tb_circuit_sink;
    tb_circuit_config cfg;
    virtual tb_circuit_if bus;
    tb_circuit_board board;
    int unsigned tile;
    tb_circuit_packet current[MAX_VCS];
    int unsigned expect_index[MAX_VCS];
    int occupancy[MAX_VCS];
    logic [VC_W-1:0] credit_queue[$];
    longint hold_until = -1;
    bit deaths = 0;

    function new(tb_circuit_config cfg, virtual tb_circuit_if bus, tb_circuit_board board,
                 int unsigned tile);
      this.cfg   = cfg;
      this.bus   = bus;
      this.board = board;
      this.tile  = tile;
      reset();
    endfunction

    function void reset();
      for (int unsigned v = 0; v < MAX_VCS; v++) begin
        current[v] = null;
        expect_index[v] = 0;
        occupancy[v] = 0;
      end
      credit_queue.delete();
      hold_until = -1;
    endfunction

    function bit idle();
      for (int unsigned v = 0; v < MAX_VCS; v++) if (current[v] != null) return 0;
      return credit_queue.size() == 0;
    endfunction

    function void fail(string what, string expected, string seen);
      tb_circuit_log::fail($sformatf("tile %s eject: %s", cfg.name(tile), what), expected, seen);
    endfunction

    // Check one notice against the packet it answers
    function void take_notice(head_t got, flit_sb_t sb, longint cycle);
      tb_circuit_packet packet = board.find(tile, got.ret);
      longint latency;
      if (packet == null) begin
        fail("notice matches no packet of this source", "a notice for a sent packet", $sformatf(
             "head %h", got));
        return;
      end
      packet.notices++;
      packet.notice_out = cycle;
      board.notices++;
      latency = cycle - packet.injected + 2;
      if (latency > board.decerr_worst) board.decerr_worst = latency;
      if (sb.kind != FLIT_SINGLE)
        fail({packet.describe(), " notice framing"}, "FLIT_SINGLE", sb.kind.name());
      if (!cfg.class_of(sb.vc))
        fail({packet.describe(), " notice class"}, "class 1", $sformatf("VC %0d", sb.vc));
      if (!got.mclass) fail({packet.describe(), " notice mclass"}, "1", "0");
      if (got.resp != RESP_DECERR)
        fail({packet.describe(), " notice resp"}, "DECERR", got.resp.name());
      if (got.dst != packet.src_coord)
        fail({packet.describe(), " notice destination"}, "the packet's source", $sformatf(
             "%h", got.dst));
      if (got.msg != packet.msg())
        fail({packet.describe(), " notice msg"}, packet.msg().name(), got.msg.name());
      if (packet.mclass)
        fail({packet.describe(), " answered by a notice"},
             "class 1 packets dropped without a notice", "a notice");
      else if (packet.expect_outcome == OUT_DELIVER && !packet.at_risk) begin
        fail({packet.describe(), " to a reachable tile got a notice"}, "a delivery", $sformatf(
             "DECERR notice after %0d cycles", latency));
      end
      tb_circuit_log::note($sformatf(
                           "%s answered by DECERR after %0d cycles (bound %0d)",
                           packet.describe(),
                           latency,
                           cfg.b_decerr()
                           ));
    endfunction

    // Check the flit of this cycle against its packet
    function bit take_flit(longint cycle);
      flit_sb_t sb;
      word_t data;
      logic [VC_W-1:0] v;
      tb_circuit_packet packet;
      head_t got;
      head_t want;
      word_t expected;
      word_t mask;
      int unsigned index;

      if (bus.eject_valid[tile] !== 1'b1) return 0;
      sb = bus.eject_sb[tile];
      data = bus.eject_data[tile];
      v = sb.vc;
      mask = {FLIT_W_MAX{1'b1}} >> (FLIT_W_MAX - cfg.flit_w);

      // Account the ejection buffer
      if (int'(v) >= int'(cfg.vcs())) begin
        fail("flit on a VC that does not exist", $sformatf("VC below %0d", cfg.vcs()), $sformatf(
             "VC %0d", v));
        return 1;
      end
      occupancy[v]++;
      credit_queue.push_back(v);
      if (occupancy[v] > int'(cfg.depth(v))) begin
        fail($sformatf("VC %0d ejection buffer", v), $sformatf("at most %0d flits", cfg.depth(v)),
             $sformatf("%0d flits", occupancy[v]));
      end

      // Start a packet or take a notice at a head
      if (current[v] == null) begin
        if (sb.kind != FLIT_HEAD && sb.kind != FLIT_SINGLE) begin
          if (!(sb.poison && deaths)) begin
            fail($sformatf("%s flit on VC %0d", sb.kind.name(), v), "a head first",
                 "no open packet");
          end
          return 1;
        end
        got = data[63:0];
        if (got.ptype == PKT_NOTICE) begin
          if (sb.poison) fail("poisoned notice", "an intact notice", $sformatf("head %h", got));
          take_notice(got, sb, cycle);
          return 1;
        end
        if (cfg.flit_w >= 128) begin
          packet =
              board.find_seq(cfg.tile_at(int'(got.src.x), int'(got.src.y)), got.ret, data[95:80]);
        end else begin
          packet = board.find(cfg.tile_at(int'(got.src.x), int'(got.src.y)), got.ret);
        end
        if (packet == null || packet.dst != tile || (cfg.flit_w >= 128 &&
                                                     data[95:80] != packet.seq[15:0])) begin
          if (!(sb.poison && deaths)) begin
            fail($sformatf("head on VC %0d", v), "a head of a packet sent to this tile", $sformatf(
                 "%h", data[127:0]));
          end
          return 1;
        end
        packet.deliveries++;
        packet.eject_vc = v;
        packet.head_out = cycle;
        if (packet.deliveries > 1) begin
          fail({packet.describe(), " head again"}, "one delivery", $sformatf(
               "delivery %0d on VC %0d", packet.deliveries, v));
        end
        if (cfg.class_of(v) != packet.mclass) begin
          fail({packet.describe(), " class"}, $sformatf("class %0d", packet.mclass), $sformatf(
               "VC %0d", v));
        end
        if (packet.switch_at >= 0 && !packet.at_risk && !cfg.is_recovery(v)) begin
          fail({packet.describe(), " through a circuit"}, "a local recovery VC", $sformatf(
               "normal VC %0d", v));
        end
        if (packet.switch_at < 0 && cfg.is_recovery(v) && !deaths) begin
          fail({packet.describe(), " on a live XY path"}, "a normal VC", $sformatf(
               "recovery VC %0d", v));
        end
        current[v] = packet;
        expect_index[v] = 0;
      end

      // Compare the flit, masking the fields that routers rewrite
      packet = current[v];
      index  = expect_index[v];
      if (sb.poison) packet.poisoned = 1;
      if (!packet.poisoned) begin
        expected = packet.flit(index, cfg.flit_w) & mask;
        if (index == 0) begin
          got = data[63:0];
          want = expected[63:0];
          got.la_port = want.la_port;
          got.age = want.age;
          got.fault_ahead = 1'b0;
          data[63:0] = got;
        end
        if (index >= packet.length || sb.kind != packet.kind(index)) begin
          fail($sformatf("%s flit %0d framing", packet.describe(), index),
               index < packet.length ? packet.kind(index).name() : "no more flits", sb.kind.name());
        end else if ((data & mask) != expected) begin
          fail($sformatf("%s flit %0d content", packet.describe(), index), $sformatf(
               "%h", expected[127:0]), $sformatf("%h", data[127:0]));
        end
      end
      expect_index[v]++;
      if (sb.kind == FLIT_TAIL || sb.kind == FLIT_SINGLE) begin
        current[v] = null;
        packet.tail_out = cycle;
        board.delivered++;
        if (packet.poisoned) begin
          board.poisoned++;
          if (!packet.at_risk) begin
            fail({packet.describe(), " poisoned"}, "an intact packet", "a poisoned packet");
          end
        end else if (expect_index[v] != packet.length) begin
          fail({packet.describe(), " length"}, $sformatf("%0d flits", packet.length), $sformatf(
               "%0d flits", expect_index[v]));
        end
        if (cycle >= board.window_start && (board.window_end < 0 || cycle < board.window_end)) begin
          board.latency_sum += cycle - packet.injected;
          board.latency_count++;
        end
      end
      return 1;
    endfunction

    // Return one credit per cycle unless the test holds them
    function void drive(longint cycle);
      credit_msg_t msg;
      logic [VC_W-1:0] v;
      msg.op = CREDIT_NONE;
      msg.vc = '0;
      if (cycle >= hold_until && credit_queue.size() != 0) begin
        v = credit_queue.pop_front();
        occupancy[v]--;
        msg.op = CREDIT_RETURN;
        msg.vc = v;
      end
      bus.eject_credit[tile] = msg;
    endfunction
  endclass

  // Per-hop view of the link words, with circuit rules that show on the wire
  // The circuit state is kept per VC and circuit tag, and the packet framing per VC.
  class tb_circuit_monitor;
    tb_circuit_config cfg;
    virtual tb_circuit_if bus;
    tb_circuit_board board;
    int unsigned expect_seq[MAX_TILES*4];
    bit checking[MAX_TILES*4];
    bit open[MAX_TILES*4][MAX_VCS];
    longint open_key[MAX_TILES*4][MAX_VCS];
    int open_tag[MAX_TILES*4][MAX_VCS];
    bit reserved[MAX_TILES*4][MAX_VCS][CIRCUIT_TAGS];
    bit committed[MAX_TILES*4][MAX_VCS][CIRCUIT_TAGS];
    bit completed[MAX_TILES*4][MAX_VCS][CIRCUIT_TAGS];
    bit killed[MAX_TILES*4][MAX_VCS][CIRCUIT_TAGS];
    bit hold[MAX_TILES*4][MAX_VCS][CIRCUIT_TAGS];
    int hop_k[MAX_TILES*4][MAX_VCS][CIRCUIT_TAGS];
    bit tail_sent[MAX_TILES*4][MAX_VCS][CIRCUIT_TAGS];
    bit seen[longint][int];
    longint probes = 0;
    longint nacks = 0;
    longint kills = 0;
    longint completes = 0;
    longint aborts = 0;
    longint recovery_flits = 0;

    // K carried by the probes, checked against the switch router's K when asked
    bit check_probe_k = 0;
    longint probe_k_count[1 << K_W];

    // Recovery VCs held per hop, summed over the measured cycles
    longint held_sum[MAX_TILES*4];
    longint held_full[MAX_TILES*4];
    longint held_cycles = 0;
    bit count_held = 0;

    // Flits and probes of the cycle, for the tests' triggers
    typedef struct {
      int hop;
      longint key;
      int index;
      bit probe;
      bit recovery;
    } crossing_t;
    crossing_t crossings[$];

    // Every accepted word, for the timing tests
    typedef struct {
      longint cycle;
      int hop;
      link_ctl_t ctl;
      logic [63:0] head;
    } word_event_t;
    bit log_words = 0;
    word_event_t words[$];

    // Probe and flit traces the tests look at
    int probe_hops[longint][$];
    int data_hops[longint][$];
    longint nack_at[int][$];

    function new(tb_circuit_config cfg, virtual tb_circuit_if bus, tb_circuit_board board);
      this.cfg   = cfg;
      this.bus   = bus;
      this.board = board;
      reset();
    endfunction

    function void reset();
      for (int h = 0; h < MAX_TILES * 4; h++) begin
        expect_seq[h] = 0;
        checking[h]   = 1;
        for (int v = 0; v < MAX_VCS; v++) begin
          open[h][v] = 0;
          open_key[h][v] = -1;
          open_tag[h][v] = -1;
          for (int t = 0; t < CIRCUIT_TAGS; t++) free_hop(h, v, t);
        end
      end
      seen.delete();
      words.delete();
      probe_hops.delete();
      data_hops.delete();
      nack_at.delete();
      probes = 0;
      nacks = 0;
      kills = 0;
      completes = 0;
      aborts = 0;
      recovery_flits = 0;
      check_probe_k = 0;
      foreach (probe_k_count[k]) probe_k_count[k] = 0;
      held_cycles = 0;
      foreach (held_sum[h]) begin
        held_sum[h]  = 0;
        held_full[h] = 0;
      end
    endfunction

    // Count the recovery VCs held on every hop, and the hops with a class fully held
    function void count_occupancy();
      held_cycles++;
      for (int h = 0; h < int'(cfg.tiles()) * 4; h++) begin
        int held[NUM_CLASSES] = '{0, 0};
        if (cfg.neighbor(h / 4, h % 4) < 0) continue;
        for (int v = 0; v < int'(cfg.vcs()); v++) begin
          if (cfg.is_recovery(VC_W'(v)) && (held_tags(h, v) != 0 || open[h][v])) begin
            held[cfg.class_of(VC_W'(v))]++;
          end
        end
        held_sum[h] += held[0] + held[1];
        if (held[0] == int'(cfg.num_rvc) || held[1] == int'(cfg.num_rvc)) held_full[h]++;
      end
    endfunction

    // End the circuit of one tag, and the packet on the VC if it was that circuit's
    function void free_hop(int h, int v, int t);
      if (open_tag[h][v] == t) begin
        open[h][v] = 0;
        open_key[h][v] = -1;
        open_tag[h][v] = -1;
      end
      reserved[h][v][t] = 0;
      committed[h][v][t] = 0;
      completed[h][v][t] = 0;
      killed[h][v][t] = 0;
      hold[h][v][t] = 0;
      tail_sent[h][v][t] = 0;
    endfunction

    // Tags of a VC that hold a circuit
    function int held_tags(int h, int v);
      int count = 0;
      for (int t = 0; t < CIRCUIT_TAGS; t++) count += int'(reserved[h][v][t] || killed[h][v][t]);
      return count;
    endfunction

    // Tag whose circuit owns the data of a VC, the one whose tail has not passed
    function int data_tag(int h, int v);
      for (int t = 0; t < CIRCUIT_TAGS; t++) begin
        if ((reserved[h][v][t] || killed[h][v][t]) && !tail_sent[h][v][t]) return t;
      end
      return -1;
    endfunction

    function string hop_name(int h);
      int other = cfg.neighbor(h / 4, h % 4);
      return {cfg.name(h / 4), ">", cfg.name(other)};
    endfunction

    function void fail(int h, int v, string what, string expected, string seen_text, int t = -1);
      tb_circuit_log::fail($sformatf("hop %s VC %0d%s: %s", hop_name(h), v,
                                     t >= 0 ? $sformatf(" tag %0d", t) : "", what), expected,
                           seen_text);
    endfunction

    // Stop the hop rules on both directions of a link that is being killed
    function void stop_checking(int tile, int index);
      int other = cfg.neighbor(tile, index);
      checking[tile*4+index] = 0;
      if (other >= 0) checking[other*4+opposite(index)] = 0;
    endfunction

    function int link_of(int h);
      int other = cfg.neighbor(h / 4, h % 4);
      return h / 4 < other ? h : other * 4 + opposite(h % 4);
    endfunction

    // Handle a backward message for hop h
    function void backward(int h, circ_msg_t circ, longint cycle);
      int v = int'(circ.vc);
      int t = int'(circ.tag);
      if (v >= MAX_VCS) return;
      if (checking[h] && !reserved[h][v][t] && !killed[h][v][t]) begin
        fail(h, v, {circ.op.name(), " for a hop that holds no circuit"}, "a probe first",
             "no probe on this tag", t);
      end
      case (circ.op)
        CIRC_ACK: begin
          if (checking[h] && completed[h][v][t])
            fail(h, v, "ACK after COMPLETE", "no message", "ACK", t);
          if (checking[h] && int'(circ.info) > hop_k[h][v][t]) begin
            fail(h, v, "ACK above the K of the circuit", $sformatf(
                 "ACK(%0d) at most", hop_k[h][v][t]), $sformatf("ACK(%0d)", circ.info), t);
          end
          if (circ.info == 0) committed[h][v][t] = 1;
        end
        CIRC_COMPLETE: begin
          completes++;
          if (checking[h] && completed[h][v][t])
            fail(h, v, "second COMPLETE", "one COMPLETE", "COMPLETE", t);
          completed[h][v][t] = 1;
          committed[h][v][t] = 1;
          if (tail_sent[h][v][t]) free_hop(h, v, t);
        end
        CIRC_NACK: begin
          nacks++;
          nack_at[h].push_back(cycle);
          if (checking[h] && completed[h][v][t])
            fail(h, v, "NACK after COMPLETE", "no message", "NACK", t);
          else if (checking[h] && committed[h][v][t]) begin
            fail(h, v, "NACK for a committed hop", "ACK, COMPLETE or KILL", "NACK", t);
          end
          if (checking[h] && open[h][v] && open_tag[h][v] == t)
            fail(h, v, "NACK while data is on the hop", "no data before commitment", "NACK", t);
          free_hop(h, v, t);
        end
        CIRC_KILL: begin
          kills++;
          if (checking[h] && completed[h][v][t])
            fail(h, v, "KILL after COMPLETE", "no message", "KILL", t);
          killed[h][v][t] = 1;
        end
        default: ;
      endcase
    endfunction

    // Handle one accepted word on hop h
    function void take_word(int h, link_ctl_t ctl, word_t payload, longint cycle);
      int v = int'(ctl.sb.vc);
      int other = cfg.neighbor(h / 4, h % 4);
      int reverse = other * 4 + opposite(h % 4);
      head_t head = payload[63:0];
      longint key = -1;
      tb_circuit_packet packet;

      // Route the circuit messages
      if (ctl.circ.op == CIRC_ABORT && int'(ctl.circ.vc) < MAX_VCS) begin
        aborts++;
        free_hop(h, int'(ctl.circ.vc), int'(ctl.circ.tag));
      end else if (ctl.circ.op != CIRC_NONE && ctl.circ.op != CIRC_FSTATE) begin
        backward(reverse, ctl.circ, cycle);
      end
      if (!ctl.has_flit || v >= MAX_VCS) return;

      // Name the packet of the flit
      if (ctl.sb.kind == FLIT_HEAD || ctl.sb.kind == FLIT_SINGLE) begin
        if (head.ptype == PKT_PROBE) begin
          probe_head_t probe = probe_head_t'(head);
          int switch_k;
          int id = tb_circuit_trace::context_id(
              cfg.tile_at(
                  int'(probe.switch_tile.x), int'(probe.switch_tile.y)
              ),
              int'(probe.switch_context)
          );
          probes++;
          packet = null;
          if (tb_circuit_trace::context_src.exists(id)) begin
            packet =
                board.find(tb_circuit_trace::context_src[id], tb_circuit_trace::context_ret[id]);
          end
          if (packet != null) begin
            seen[packet.key()][link_of(h)] = 1;
            probe_hops[packet.key()].push_back(h);
            crossings.push_back('{h, packet.key(), 0, 1, 1});
          end
          if (checking[h] && !cfg.is_recovery(ctl.sb.vc)) begin
            fail(h, v, "probe on a normal VC", "a recovery VC", "a normal VC");
          end
          begin
            int t = int'(probe.tag);
            if (checking[h] && (reserved[h][v][t] || killed[h][v][t])) begin
              fail(h, v, "probe on a hop that is still held", "a free tag", $sformatf(
                   "reserved %0d killed %0d completed %0d",
                   reserved[h][v][t],
                   killed[h][v][t],
                   completed[h][v][t]
                   ), t);
            end else if (checking[h] && (open[h][v] || data_tag(h, v) >= 0)) begin
              fail(h, v, "probe on a VC whose data owner's tail has not passed",
                   "the tail of the other tag first", $sformatf(
                   "open %0d, tag %0d owns the data", open[h][v], data_tag(h, v)), t);
            end
            free_hop(h, v, t);
            reserved[h][v][t] = 1;
            hold[h][v][t] = head.hold;
            hop_k[h][v][t] = int'(probe.k);
            committed[h][v][t] = probe.k == '0 && !head.hold;
          end
          probe_k_count[probe.k]++;
          switch_k = id >= 0 ? int'(bus.cfg[id/(1<<SWITCH_CONTEXT_W)].k_distance) : -1;
          if (check_probe_k && int'(probe.k) != switch_k) begin
            fail(h, v, "probe K differs from its switch router", $sformatf("K %0d", switch_k),
                 $sformatf("K %0d", probe.k));
          end
          return;
        end
        if (head.ptype == PKT_DATA) begin
          // Name the packet by the sequence number of a wide head, since handles repeat
          if (cfg.flit_w >= 128) begin
            packet = board.find_seq(cfg.tile_at(int'(head.src.x), int'(head.src.y)), head.ret,
                                    payload[95:80]);
          end else begin
            packet = board.find(cfg.tile_at(int'(head.src.x), int'(head.src.y)), head.ret);
          end
          if (packet != null) begin
            longint trace_key = board.ret_key(packet.src, packet.ret());
            key = packet.key();
            if (!cfg.is_recovery(ctl.sb.vc)) tb_circuit_trace::arrive[trace_key] = cycle;
            else if (!tb_circuit_trace::recovery.exists(trace_key)) begin
              tb_circuit_trace::recovery[trace_key] = cycle;
            end
          end
        end
      end else if (!ctl.sb.poison) begin
        key = longint'(cfg.tile_at(int'(payload[59:56]), int'(payload[63:60]))) * 65536 +
            longint'(payload[47:32]);
      end
      if (key >= 0) begin
        seen[key][link_of(h)] = 1;
        crossings.push_back(
            '{h, key,
            ctl.sb.kind == FLIT_HEAD || ctl.sb.kind == FLIT_SINGLE ? 0 : int'(payload[31:24]), 0,
            cfg.is_recovery(ctl.sb.vc)});
      end
      if (cfg.is_recovery(ctl.sb.vc)) begin
        recovery_flits++;
        if (key >= 0 && (ctl.sb.kind == FLIT_HEAD || ctl.sb.kind == FLIT_SINGLE)) begin
          data_hops[key].push_back(h);
        end
      end
      if (!checking[h]) return;

      // Framing on every VC
      if (ctl.sb.kind == FLIT_HEAD || ctl.sb.kind == FLIT_SINGLE) begin
        int t = cfg.is_recovery(ctl.sb.vc) ? data_tag(h, v) : -1;
        if (open[h][v])
          fail(h, v, "head inside an open packet", "a body or tail flit", ctl.sb.kind.name());
        if (cfg.is_recovery(ctl.sb.vc)) begin
          // A KILL may cross a head already on its way, so only the reservation is checked
          if (t < 0 || !reserved[h][v][t]) begin
            fail(h, v, "data head on a recovery VC", "a hop reserved by a probe",
                 "no probe since the last tail on the VC");
          end else if (!committed[h][v][t]) begin
            fail(h, v, "data head on an uncommitted hop", "ACK(0) or COMPLETE first",
                 hold[h][v][t] ? "hold mode without COMPLETE" : "no ACK(0)", t);
          end
        end
        open[h][v] = ctl.sb.kind == FLIT_HEAD;
        open_key[h][v] = key;
        open_tag[h][v] = t;
      end else begin
        if (!open[h][v]) begin
          fail(h, v, $sformatf("%s flit outside a packet", ctl.sb.kind.name()), "a head first",
               "no open packet");
        end else if (!ctl.sb.poison && key != open_key[h][v] && open_key[h][v] >= 0) begin
          fail(h, v, "flits of two packets interleaved", $sformatf("packet key %0d", open_key[h][v]
               ), $sformatf("packet key %0d", key));
        end
        if (ctl.sb.kind == FLIT_TAIL) open[h][v] = 0;
      end
      if (cfg.is_recovery(ctl.sb.vc) && !open[h][v]) begin
        int t = data_tag(h, v);
        if (t >= 0) begin
          tail_sent[h][v][t] = 1;
          if (completed[h][v][t]) free_hop(h, v, t);
        end
      end
    endfunction

    // Look at every link word sent in the cycle that ends
    function void sample (longint cycle);
      crossings.delete();
      if (count_held) count_occupancy();
      for (int t = 0; t < int'(cfg.tiles()); t++) begin
        for (int m = 0; m < 4; m++) begin
          int h = t * 4 + m;
          link_word_t word;
          link_ctl_t ctl;
          word_t payload;
          bit sequenced;
          if (cfg.neighbor(t, m) < 0 || bus.tx_valid[t][m] !== 1'b1) continue;
          word = bus.tx_word[t][m];
          ctl = link_ctl_t'(word >> (CRC_W + cfg.flit_w));
          payload = word_t'(word >> CRC_W) & ({FLIT_W_MAX{1'b1}} >> (FLIT_W_MAX - cfg.flit_w));
          sequenced = ctl.has_flit || ctl.credit.op != CREDIT_NONE || ctl.circ.op != CIRC_NONE;

          // Replays repeat old numbers, so only the next number counts
          if (!sequenced || int'(ctl.seq) != int'(expect_seq[h])) continue;
          expect_seq[h] = (expect_seq[h] + 1) % (1 << SEQ_W);
          if (log_words) words.push_back('{cycle, h, ctl, payload[63:0]});
          take_word(h, ctl, payload, cycle);
        end
      end
    endfunction

    // Mark every unfinished packet whose flits or probe used a link as cut
    function int mark_at_risk(int tile, int index);
      int link = link_of(tile * 4 + index);
      int count = 0;
      foreach (board.packets[i]) begin
        tb_circuit_packet packet = board.packets[i];
        bit used = 0;
        if (packet.at_risk || packet.injected < 0 || board.done(packet)) continue;
        if (seen.exists(packet.key()) && seen[packet.key()].exists(link)) used = 1;
        if (used) begin
          packet.at_risk = 1;
          count++;
        end
      end
      return count;
    endfunction
  endclass
endpackage
