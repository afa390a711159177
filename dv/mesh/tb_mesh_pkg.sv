// Mesh testbench classes

package tb_mesh_pkg;
  import lnc_pkg::*;

  localparam int unsigned MAX_TILES = MESH_DIM_MAX * MESH_DIM_MAX;
  localparam int unsigned MAX_VCS = 2 * (VC_COUNT_MAX + VC_COUNT_MAX);
  localparam int unsigned ERROR_LIMIT = 20;
  localparam real THROUGHPUT_TARGET = 0.35;
  localparam int unsigned HOP_TARGET = 4;

  typedef logic [FLIT_W_MAX-1:0] word_t;
  typedef int unsigned int_queue_t[$];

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

  // Key a head by source, destination and sequence
  function automatic logic [31:0] head_key(head_t head);
    return {head.src, head.dst, 5'd0, head.ret.write, head.ret.tag, head.ret.epoch};
  endfunction

  function automatic bit chance(int unsigned per_million);
    return $urandom_range(999_999) < per_million;
  endfunction

  // Failure count
  class tb_mesh_log;
    static int errors = 0;
    static longint cycle = 0;

    static function void fail(string text);
      errors++;
      $error("cycle %0d: %s", cycle, text);
      if (errors >= ERROR_LIMIT) $fatal(1, "stopping after %0d errors", errors);
    endfunction
  endclass

  // Mesh and VC sizes of one run
  class tb_mesh_config;
    int unsigned mesh_x;
    int unsigned mesh_y;
    int unsigned flit_w;
    int unsigned num_vc;
    int unsigned num_rvc;
    int unsigned depth_normal;
    int unsigned depth_recovery;

    function new(int unsigned mesh_x, int unsigned mesh_y, int unsigned flit_w, int unsigned num_vc,
                 int unsigned num_rvc, int unsigned depth_normal, int unsigned depth_recovery);
      this.mesh_x = mesh_x;
      this.mesh_y = mesh_y;
      this.flit_w = flit_w;
      this.num_vc = num_vc;
      this.num_rvc = num_rvc;
      this.depth_normal = depth_normal;
      this.depth_recovery = depth_recovery;
    endfunction

    function int unsigned tiles();
      return mesh_x * mesh_y;
    endfunction

    function coord_t coord(int unsigned tile);
      coord_t here;
      here.x = COORD_W'(tile % mesh_x);
      here.y = COORD_W'(tile / mesh_x);
      return here;
    endfunction

    function int unsigned hops(int unsigned src, int unsigned dst);
      coord_t a = coord(src);
      coord_t b = coord(dst);
      int dx = int'(a.x) - int'(b.x);
      int dy = int'(a.y) - int'(b.y);
      return (dx < 0 ? -dx : dx) + (dy < 0 ? -dy : dy);
    endfunction

    function int unsigned vcs();
      return NUM_CLASSES * (num_vc + num_rvc);
    endfunction

    function logic [VC_W-1:0] normal(logic mclass, int unsigned index);
      return normal_vc(mclass, index, num_vc, num_rvc);
    endfunction

    function bit is_normal(logic [VC_W-1:0] vc);
      return int'(vc) < int'(vcs()) && !vc_is_recovery(vc, num_vc, num_rvc);
    endfunction

    function logic class_of(logic [VC_W-1:0] vc);
      return vc_class(vc, num_vc, num_rvc);
    endfunction

    function int unsigned depth(logic [VC_W-1:0] vc);
      return vc_depth(vc, num_vc, num_rvc, depth_normal, depth_recovery);
    endfunction

    function string describe();
      string sizes = $sformatf("%0dx%0d FLIT_W %0d", mesh_x, mesh_y, flit_w);
      string vcs = $sformatf("NUM_VC %0d NUM_RVC %0d", num_vc, num_rvc);
      string depths = $sformatf("VC_DEPTH %0d RVC_DEPTH %0d", depth_normal, depth_recovery);
      return {sizes, " ", vcs, " ", depths};
    endfunction
  endclass

  // One synthetic packet
  class tb_mesh_packet;
    int unsigned src;
    int unsigned dst;
    coord_t src_coord;
    coord_t dst_coord;
    logic mclass;
    logic qos;
    int unsigned length;
    int unsigned seq;
    logic [VC_W-1:0] vc;
    longint created = -1;
    longint injected = -1;
    longint head_out = -1;
    longint tail_out = -1;

    function logic [31:0] key();
      return head_key(head());
    endfunction

    function head_t head();
      head_t fields = '0;
      fields.dst = dst_coord;
      fields.src = src_coord;
      fields.mclass = mclass;
      fields.qos = qos;
      fields.age = '0;
      fields.la_port = xy_port(src_coord, dst_coord);
      fields.ptype = PKT_DATA;
      fields.ret.write = seq[10];
      fields.ret.tag = seq[9:4];
      fields.ret.epoch = seq[3:0];
      fields.msg = mclass ? MSG_READ_RESP : MSG_WRITE_REQ;
      return fields;
    endfunction

    function flit_kind_e kind(int unsigned index);
      if (length == 1) return FLIT_SINGLE;
      if (index == 0) return FLIT_HEAD;
      if (index == length - 1) return FLIT_TAIL;
      return FLIT_BODY;
    endfunction

    // Fill the bits above 63 from the packet and flit index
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

    // Put source, destination, sequence, index and checksum in bits 63:0 of a body flit
    function word_t flit(int unsigned index, int unsigned flit_w);
      word_t data = upper(index, flit_w);
      if (index == 0) begin
        data[63:0] = head();
      end else begin
        data[63:24] = {src_coord, dst_coord, seq[15:0], index[7:0]};
        data[23:0]  = checksum(data, flit_w);
      end
      return data;
    endfunction

    function string describe();
      string path = $sformatf("packet %0d->%0d seq %0d", src, dst, seq);
      string kind = $sformatf("class %0d qos %0d length %0d vc %0d", mclass, qos, length, vc);
      return {path, " ", kind};
    endfunction
  endclass

  // Packets in the network
  class tb_mesh_scoreboard;
    tb_mesh_packet in_network[logic [31:0]];
    int unsigned pending = 0;
    longint injected = 0;
    longint delivered = 0;
    longint window_start = -1;
    longint window_end = -1;
    longint window_flits = 0;
    longint window_offered = 0;
    longint window_packets = 0;
    longint window_latency = 0;

    function void add(tb_mesh_packet packet);
      logic [31:0] key = packet.key();
      if (in_network.exists(key)) begin
        tb_mesh_log::fail($sformatf("testbench reused key %h for %s", key, packet.describe()));
      end
      in_network[key] = packet;
      pending++;
      injected++;
    endfunction

    function tb_mesh_packet claim(logic [31:0] key);
      tb_mesh_packet packet;
      if (!in_network.exists(key)) return null;
      packet = in_network[key];
      in_network.delete(key);
      return packet;
    endfunction

    function void finish(tb_mesh_packet packet, longint cycle);
      packet.tail_out = cycle;
      pending--;
      delivered++;
      if (cycle >= window_start && cycle < window_end) begin
        window_packets++;
        window_latency += cycle - packet.created;
      end
    endfunction
  endclass

  // Traffic source at one local port
  class tb_mesh_source;
    tb_mesh_config cfg;
    virtual tb_mesh_if bus;
    tb_mesh_scoreboard board;
    int unsigned tile;
    tb_mesh_packet waiting[NUM_CLASSES][$];
    tb_mesh_packet active[MAX_VCS];
    int unsigned next_flit[MAX_VCS];
    int credits[MAX_VCS];
    int depth[MAX_VCS];
    int unsigned turn = 0;

    function new(tb_mesh_config cfg, virtual tb_mesh_if bus, tb_mesh_scoreboard board,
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

    // Apply the credit message of this cycle
    function void take_credit();
      credit_msg_t msg = bus.inject_credit[tile];
      string text;
      if (msg.op == CREDIT_NONE) return;
      if (!cfg.is_normal(msg.vc)) begin
        text = $sformatf("inject credit %s for VC %0d, not a normal VC", msg.op.name(), msg.vc);
        tb_mesh_log::fail($sformatf("tile %0d: %s", tile, text));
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
        text = $sformatf("inject VC %0d holds %0d credits", msg.vc, credits[msg.vc]);
        text = $sformatf("%s at depth %0d after %s", text, depth[msg.vc], msg.op.name());
        tb_mesh_log::fail($sformatf("tile %0d: %s", tile, text));
      end
    endfunction

    // Drive one flit on the inject port
    function void drive(longint cycle);
      int chosen = -1;
      int unsigned start;
      int unsigned index;
      tb_mesh_packet packet;
      flit_sb_t sb;

      // Start queued packets on idle VCs
      for (int c = 0; c < NUM_CLASSES; c++) begin
        start = $urandom_range(cfg.num_vc - 1);
        for (int unsigned i = 0; i < cfg.num_vc; i++) begin
          logic [VC_W-1:0] v = cfg.normal(1'(c), (start + i) % cfg.num_vc);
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

  // Traffic sink at one local port
  class tb_mesh_sink;
    tb_mesh_config cfg;
    virtual tb_mesh_if bus;
    tb_mesh_scoreboard board;
    int unsigned tile;
    tb_mesh_packet current[MAX_VCS];
    int unsigned expect_index[MAX_VCS];
    int occupancy[MAX_VCS];
    logic [VC_W-1:0] credit_queue[$];
    bit backpressure = 0;
    int unsigned hold_chance = 0;
    int unsigned hold_max = 0;
    int unsigned hold_left = 0;

    function new(tb_mesh_config cfg, virtual tb_mesh_if bus, tb_mesh_scoreboard board,
                 int unsigned tile);
      this.cfg   = cfg;
      this.bus   = bus;
      this.board = board;
      this.tile  = tile;
      for (int unsigned v = 0; v < MAX_VCS; v++) begin
        current[v] = null;
        expect_index[v] = 0;
        occupancy[v] = 0;
      end
    endfunction

    function bit idle();
      for (int unsigned v = 0; v < MAX_VCS; v++) begin
        if (current[v] != null || occupancy[v] != 0) return 0;
      end
      return credit_queue.size() == 0;
    endfunction

    function void fail(string text);
      tb_mesh_log::fail($sformatf("tile %0d eject: %s", tile, text));
    endfunction

    // Check the flit of this cycle against its packet
    function bit take_flit(longint cycle);
      flit_sb_t sb;
      word_t data;
      logic [VC_W-1:0] v;
      tb_mesh_packet packet;
      head_t got;
      head_t want;
      word_t expected;
      int unsigned index;

      if (bus.eject_valid[tile] !== 1'b1) return 0;
      sb = bus.eject_sb[tile];
      data = bus.eject_data[tile];
      v = sb.vc;

      // Account the ejection buffer
      if (int'(v) >= int'(cfg.vcs())) begin
        fail($sformatf("flit on VC %0d, only %0d VCs exist", v, cfg.vcs()));
        return 1;
      end
      occupancy[v]++;
      credit_queue.push_back(v);
      if (occupancy[v] > int'(cfg.depth(v))) begin
        fail($sformatf("VC %0d holds %0d flits, buffer depth %0d", v, occupancy[v], cfg.depth(v)));
      end
      if (sb.poison) fail($sformatf("poisoned flit on VC %0d in a fault-free mesh", v));
      if (!cfg.is_normal(v)) fail($sformatf("flit on recovery VC %0d in a fault-free mesh", v));

      // Start a packet at its head
      if (current[v] == null) begin
        if (sb.kind != FLIT_HEAD && sb.kind != FLIT_SINGLE) begin
          fail($sformatf("%s flit on VC %0d with no open packet", sb.kind.name(), v));
          return 1;
        end
        got = data[63:0];
        packet = board.claim(head_key(got));
        if (packet == null) begin
          fail($sformatf("head %h on VC %0d matches no packet in the network", data[63:0], v));
          return 1;
        end
        packet.head_out = cycle;
        if (packet.dst != tile) begin
          fail($sformatf("%s delivered to the wrong tile", packet.describe()));
        end
        if (cfg.class_of(v) != packet.mclass) begin
          fail($sformatf("%s ejected on VC %0d of the other class", packet.describe(), v));
        end
        if (sb.kind != packet.kind(0)) begin
          fail($sformatf("%s head arrives as %s", packet.describe(), sb.kind.name()));
        end
        want = packet.head();
        got.la_port = want.la_port;
        got.age = want.age;
        expected = packet.flit(0, cfg.flit_w);
        if (got != want || (data >> 64) != (expected >> 64)) begin
          fail($sformatf("%s head corrupt: got %h, want %h", packet.describe(), data, expected));
        end
        if (packet.length == 1) begin
          board.finish(packet, cycle);
        end else begin
          current[v] = packet;
          expect_index[v] = 1;
        end
        return 1;
      end

      // Continue the open packet of this VC
      packet = current[v];
      index  = expect_index[v];
      if (sb.kind != packet.kind(index)) begin
        fail($sformatf("%s flit %0d arrives as %s", packet.describe(), index, sb.kind.name()));
      end
      expected = packet.flit(index, cfg.flit_w);
      if (data[23:0] != packet.checksum(data, cfg.flit_w)) begin
        fail($sformatf("%s flit %0d fails its checksum", packet.describe(), index));
      end else if (data != expected) begin
        string text = $sformatf("got %h, want %h", data[63:0], expected[63:0]);
        fail($sformatf("%s flit %0d corrupt or out of order: %s", packet.describe(), index, text));
      end
      expect_index[v]++;
      if (index + 1 >= packet.length) begin
        current[v] = null;
        board.finish(packet, cycle);
      end
      return 1;
    endfunction

    // Return at most one credit, or hold them back for a while
    function void drive();
      credit_msg_t msg;
      logic [VC_W-1:0] v;
      msg.op = CREDIT_NONE;
      msg.vc = '0;
      if (hold_left > 0) begin
        hold_left--;
      end else if (backpressure && $urandom_range(99) < hold_chance) begin
        hold_left = $urandom_range(hold_max, 1);
      end
      if (hold_left == 0 && credit_queue.size() != 0) begin
        v = credit_queue.pop_front();
        occupancy[v]--;
        msg.op = CREDIT_RETURN;
        msg.vc = v;
      end
      bus.eject_credit[tile] = msg;
    endfunction
  endclass

  // Sources, sinks, scoreboard and tests
  class tb_mesh_env;
    tb_mesh_config cfg;
    virtual tb_mesh_if bus;
    tb_mesh_scoreboard board;
    tb_mesh_source sources[$];
    tb_mesh_sink sinks[$];
    string name;
    longint cycle = 0;
    longint limit = 100_000;
    longint stall_limit = 5_000;
    longint report_period = 2_000;
    longint last_progress = 0;
    longint ejected_total = 0;
    bit running = 0;

    // Packet generation
    bit generate_on = 0;
    int unsigned rate_ppm = 0;
    int unsigned min_length = 1;
    int unsigned max_length = 1;
    bit allow_self = 1;
    bit random_qos = 0;
    int budget = -1;
    int unsigned seq_next[int unsigned];

    function new(tb_mesh_config cfg, virtual tb_mesh_if bus, string name);
      this.cfg = cfg;
      this.bus = bus;
      this.name = name;
      board = new();
      for (int unsigned t = 0; t < cfg.tiles(); t++) begin
        tb_mesh_source source = new(cfg, bus, board, t);
        tb_mesh_sink   sink = new(cfg, bus, board, t);
        sources.push_back(source);
        sinks.push_back(sink);
      end
    endfunction

    function tb_mesh_packet make_packet(int unsigned src, int unsigned dst, logic mclass, logic qos,
                                        int unsigned length);
      tb_mesh_packet packet = new();
      int unsigned   pair = src * MAX_TILES + dst;
      packet.src = src;
      packet.dst = dst;
      packet.src_coord = cfg.coord(src);
      packet.dst_coord = cfg.coord(dst);
      packet.mclass = mclass;
      packet.qos = qos;
      packet.length = length;
      if (!seq_next.exists(pair)) seq_next[pair] = 0;
      packet.seq = seq_next[pair];
      seq_next[pair]++;
      packet.created = cycle;
      return packet;
    endfunction

    function void offer(tb_mesh_packet packet);
      sources[packet.src].waiting[packet.mclass].push_back(packet);
    endfunction

    // Create this cycle's packets
    function void generate_packets();
      for (int unsigned t = 0; t < cfg.tiles(); t++) begin
        int unsigned dst;
        int unsigned length;
        logic mclass;
        logic qos;
        if (budget == 0) return;
        if (!chance(rate_ppm)) continue;
        if (allow_self) begin
          dst = $urandom_range(cfg.tiles() - 1);
        end else begin
          dst = $urandom_range(cfg.tiles() - 2);
          if (dst >= t) dst++;
        end
        mclass = 1'($urandom_range(1));
        qos = random_qos ? 1'($urandom_range(1)) : 1'b0;
        length = $urandom_range(max_length, min_length);
        offer(make_packet(t, dst, mclass, qos, length));
        if (cycle >= board.window_start && cycle < board.window_end) begin
          board.window_offered += longint'(length);
        end
        if (budget > 0) budget--;
      end
    endfunction

    // Take the outputs of the cycle that ends
    function void sample_outputs();
      longint flits = 0;
      tb_mesh_log::cycle = cycle;
      if (!running) begin
        cycle++;
        return;
      end
      for (int unsigned t = 0; t < cfg.tiles(); t++) begin
        sources[t].take_credit();
        flits += sinks[t].take_flit(cycle);
      end
      ejected_total += flits;
      if (cycle >= board.window_start && cycle < board.window_end) board.window_flits += flits;
      if (flits != 0 || board.pending == 0) last_progress = cycle;
      if (cycle - last_progress > stall_limit) begin
        $fatal(1, "cycle %0d: no flit ejected for %0d cycles with %0d packets in the network",
               cycle, stall_limit, board.pending);
      end
      if (cycle >= limit) $fatal(1, "cycle %0d: watchdog expired", cycle);
      if (report_period != 0 && cycle % report_period == 0) begin
        $display("[%0d] %s: injected %0d delivered %0d in network %0d", cycle, name,
                 board.injected, board.delivered, board.pending);
      end
      cycle++;
    endfunction

    // Drive the inputs of the current cycle
    function void drive_inputs();
      if (!running) return;
      if (generate_on) generate_packets();
      for (int unsigned t = 0; t < cfg.tiles(); t++) begin
        sources[t].drive(cycle);
        sinks[t].drive();
      end
    endfunction

    task wait_cycles(int unsigned count);
      repeat (count) @(posedge bus.clk);
    endtask

    function bit sources_idle();
      foreach (sources[t]) if (!sources[t].idle()) return 0;
      return 1;
    endfunction

    function bit sinks_idle();
      foreach (sinks[t]) if (!sinks[t].idle()) return 0;
      return 1;
    endfunction

    function void set_backpressure(bit on, int unsigned chance_percent, int unsigned hold_max);
      foreach (sinks[t]) begin
        sinks[t].backpressure = on;
        sinks[t].hold_chance = chance_percent;
        sinks[t].hold_max = hold_max;
        if (!on) sinks[t].hold_left = 0;
      end
    endfunction

    // Stop generating, let started packets arrive and check that every credit is home
    task drain(bit drop_queued);
      generate_on = 0;
      if (drop_queued) begin
        foreach (sources[t]) begin
          sources[t].waiting[0].delete();
          sources[t].waiting[1].delete();
        end
      end
      while (!sources_idle() || board.pending != 0) @(posedge bus.clk);
      set_backpressure(0, 0, 0);
      while (!sinks_idle()) @(posedge bus.clk);
      wait_cycles(32);
      check_idle();
    endtask

    function void check_idle();
      foreach (sources[t]) begin
        for (int unsigned v = 0; v < cfg.vcs(); v++) begin
          int credits = sources[t].credits[v];
          int depth = sources[t].depth[v];
          string text;
          if (!cfg.is_normal(VC_W'(v))) continue;
          if (credits == int'(cfg.depth_normal) && depth == int'(cfg.depth_normal)) continue;
          text = $sformatf("VC %0d has %0d credits at depth %0d", v, credits, depth);
          tb_mesh_log::fail($sformatf(
                            "tile %0d: idle inject %s, want %0d", t, text, cfg.depth_normal));
        end
        if (!sinks[t].idle()) begin
          tb_mesh_log::fail($sformatf("tile %0d: sink not idle after the drain", t));
        end
      end
      if (board.in_network.num() != 0) begin
        tb_mesh_log::fail($sformatf("%0d packets never arrived", board.in_network.num()));
      end
    endfunction

    // Random packets of 1 to 8 flits, both classes, with sink backpressure
    task run_smoke(int unsigned packets);
      int unsigned first = packets / 2;
      $display("[%0d] %s: smoke on %s, %0d packets", cycle, name, cfg.describe(), packets);
      limit = cycle + 200 * packets + 20_000;
      min_length = 1;
      max_length = 8;
      allow_self = 1;
      random_qos = 1;

      // Free-flowing sinks
      rate_ppm = 30_000;
      budget = first;
      generate_on = 1;
      while (budget != 0) @(posedge bus.clk);
      $display("[%0d] %s: first %0d packets offered, sinks now hold credits back", cycle, name,
               first);

      // Sinks that hold credits back, heavier load
      set_backpressure(1, 5, 60);
      rate_ppm = 80_000;
      budget   = packets - first;
      while (budget != 0) @(posedge bus.clk);
      drain(0);
      if (board.delivered != longint'(packets)) begin
        tb_mesh_log::fail($sformatf("%0d of %0d packets delivered", board.delivered, packets));
      end
      $display("[%0d] %s: %0d packets and %0d flits delivered", cycle, name, board.delivered,
               ejected_total);
    endtask

    // Pick the farthest tile and distinct random others
    function automatic int_queue_t pick_destinations(int unsigned src, int unsigned count);
      int_queue_t picked;
      int unsigned farthest = src;
      bit taken[int unsigned];
      for (int unsigned t = 0; t < cfg.tiles(); t++) begin
        if (cfg.hops(src, t) > cfg.hops(src, farthest)) farthest = t;
      end
      picked.push_back(farthest);
      taken[farthest] = 1;
      taken[src] = 1;
      while (picked.size() < count && picked.size() < cfg.tiles() - 1) begin
        int unsigned dst = $urandom_range(cfg.tiles() - 1);
        if (taken.exists(dst)) continue;
        taken[dst] = 1;
        picked.push_back(dst);
      end
      return picked;
    endfunction

    // Send one packet at a time and fit the hop latency over path length
    task run_zero_load(int unsigned paths_per_source);
      int unsigned packets;
      int unsigned count = 0;
      real sum_n = 0, sum_l = 0, sum_nn = 0, sum_nl = 0;
      int latency_of_self[int unsigned];
      int latency_by_hops[int unsigned][$];
      real slope;
      real worst = 0;
      real best = 1.0e9;
      string worst_path = "none";

      $display("[%0d] %s: zero load on %s", cycle, name, cfg.describe());
      packets = cfg.tiles() * (paths_per_source + 1);
      limit   = cycle + 80 * longint'(packets) + 20_000;

      // Measure the self paths first to learn each source's offset
      for (int unsigned pass = 0; pass < 2; pass++) begin
        for (int unsigned src = 0; src < cfg.tiles(); src++) begin
          int unsigned targets[$];
          if (pass == 0) begin
            targets.push_back(src);
          end else begin
            targets = pick_destinations(src, paths_per_source);
          end
          foreach (targets[i]) begin
            int unsigned dst = targets[i];
            tb_mesh_packet packet;
            int latency;
            int unsigned n;
            packet = make_packet(src, dst, 1'(count % 2), 1'b0, 1);
            offer(packet);
            while (packet.tail_out < 0) @(posedge bus.clk);
            wait_cycles(4);
            latency = int'(packet.head_out - packet.injected);
            n = cfg.hops(src, dst);
            latency_by_hops[n].push_back(latency);
            sum_n += n;
            sum_l += latency;
            sum_nn += n * n;
            sum_nl += n * latency;
            count++;
            if (src == dst) begin
              latency_of_self[src] = latency;
            end else begin
              real per_hop = real'(latency - latency_of_self[src]) / n;
              if (per_hop < best) best = per_hop;
              if (per_hop > worst) begin
                worst = per_hop;
                worst_path = $sformatf("%0d->%0d (%0d hops, %0d cycles)", src, dst, n, latency);
              end
            end
          end
        end
      end

      // Summarize by path length
      foreach (latency_by_hops[n]) begin
        int low = latency_by_hops[n][0];
        int high = low;
        for (int i = 0; i < latency_by_hops[n].size(); i++) begin
          if (latency_by_hops[n][i] < low) low = latency_by_hops[n][i];
          if (latency_by_hops[n][i] > high) high = latency_by_hops[n][i];
        end
        $display("[%0d] %s: %0d hops, %0d paths, head latency %0d to %0d cycles", cycle, name, n,
                 latency_by_hops[n].size(), low, high);
      end
      slope = (count * sum_nl - sum_n * sum_l) / (count * sum_nn - sum_n * sum_n);
      $display("[%0d] %s: slowest hop per path %0.2f cycles on %s", cycle, name, worst, worst_path);
      $display("FIGURE hop_latency %0.2f cycles target %0d", slope, HOP_TARGET);

      // The pipeline is specified cycle by cycle, so a faster hop fails as well
      if (slope < HOP_TARGET - 1e-6 || slope > HOP_TARGET + 1e-6 || worst > HOP_TARGET + 1e-6 ||
          best < HOP_TARGET - 1e-6) begin
        string text = $sformatf("paths from %0.2f to %0.2f cycles per hop", best, worst);
        tb_mesh_log::fail($sformatf("hop latency %0.2f, %s, target %0d", slope, text, HOP_TARGET));
      end
      drain(0);
    endtask

    // Uniform random 4-flit packets at rising offered loads
    task run_throughput(int unsigned warmup, int unsigned window, string loads);
      int unsigned load_ppt[$];
      real best = 0;
      bit saturated = 0;
      int unsigned value = 0;
      bit digits = 0;

      // Parse loads in flits per node per 1000 cycles
      for (int i = 0; i <= loads.len(); i++) begin
        if (i < loads.len() && loads[i] >= "0" && loads[i] <= "9") begin
          value  = value * 10 + int'(loads[i]) - int'("0");
          digits = 1;
        end else if (digits) begin
          load_ppt.push_back(value);
          value  = 0;
          digits = 0;
        end
      end
      $display("[%0d] %s: throughput on %s, warm-up %0d and window %0d cycles per load", cycle,
               name, cfg.describe(), warmup, window);
      limit = cycle + load_ppt.size() * (longint'(warmup) + longint'(window)) + 20_000;
      min_length = 4;
      max_length = 4;
      allow_self = 0;
      random_qos = 0;
      budget = -1;

      foreach (load_ppt[i]) begin
        real offered = load_ppt[i] / 1000.0;
        real generated;
        real accepted;
        real latency;

        // Warm up, then count ejected flits over the window
        rate_ppm = load_ppt[i] * 1000 / 4;
        board.window_start = cycle + longint'(warmup);
        board.window_end = cycle + longint'(warmup) + longint'(window);
        board.window_flits = 0;
        board.window_offered = 0;
        board.window_packets = 0;
        board.window_latency = 0;
        generate_on = 1;
        while (cycle <= board.window_end) @(posedge bus.clk);
        generated = real'(board.window_offered) / (real'(window) * cfg.tiles());
        accepted  = real'(board.window_flits) / (real'(window) * cfg.tiles());
        latency   = 0.0;
        if (board.window_packets != 0) latency = real'(board.window_latency) / board.window_packets;
        $display("[%0d] %s: offered %0.3f generated %0.3f accepted %0.3f flits/node/cycle", cycle,
                 name, offered, generated, accepted);
        $display("[%0d] %s: mean packet latency %0.1f cycles", cycle, name, latency);

        // Require the whole generated load below the target
        if (offered < THROUGHPUT_TARGET) begin
          if (accepted < 0.95 * generated) begin
            tb_mesh_log::fail(
                $sformatf("generated %0.3f but accepted %0.3f flits/node/cycle", generated, accepted
                ));
          end
        end else begin
          saturated = 1;
        end
        if (accepted > best) best = accepted;
      end

      // Drop queued packets and let the started ones arrive
      drain(1);
      if (saturated) begin
        $display("FIGURE throughput_%0dx%0d %0.3f flits/node/cycle target %0.2f", cfg.mesh_x,
                 cfg.mesh_y, best, THROUGHPUT_TARGET);
        if (best < THROUGHPUT_TARGET) begin
          tb_mesh_log::fail(
              $sformatf("accepted %0.3f flits/node/cycle, target %0.2f", best, THROUGHPUT_TARGET));
        end
      end
    endtask
  endclass
endpackage
