// Allocator testbench classes

package tb_lnc_alloc_pkg;
  import lnc_pkg::*;

  localparam int unsigned NUM_VC = NUM_VC_DEFAULT;
  localparam int unsigned NUM_RVC = NUM_RVC_DEFAULT;
  localparam int unsigned NVC = NUM_CLASSES * (NUM_VC + NUM_RVC);
  localparam int unsigned VC_DEPTH = VC_DEPTH_DEFAULT;
  localparam int unsigned RVC_DEPTH = RVC_DEPTH_DEFAULT;
  localparam int unsigned PRIO_W = 2;
  localparam int PRIO_TOP = 3;
  localparam int QUEUE_LIMIT = 12;
  localparam int AGE_LIMIT = 48;
  localparam int STARVE_BOUND = 400;

  // Signals driven into the allocator for one cycle
  typedef struct packed {
    logic [NUM_PORTS-1:0][NVC-1:0]             front_valid;
    flit_kind_e [NUM_PORTS-1:0][NVC-1:0]       front_kind;
    port_e [NUM_PORTS-1:0][NVC-1:0]            front_port;
    logic [NUM_PORTS-1:0][NVC-1:0][PRIO_W-1:0] front_prio;
    logic [NUM_PORTS-1:0][NVC-1:0]             front_switch;
    logic [NUM_PORTS-1:0][NVC-1:0]             vc_free;
    logic [NUM_PORTS-1:0][NVC-1:0]             credit_ok;
    logic [NUM_PORTS-1:0]                      port_ready;
    logic [NUM_PORTS-1:0][NVC-1:0]             bind_load;
    port_e [NUM_PORTS-1:0][NVC-1:0]            bind_port;
    logic [NUM_PORTS-1:0][NVC-1:0][VC_W-1:0]   bind_vc;
  } drive_t;

  // Grants sampled from the allocator in one cycle
  typedef struct packed {
    logic [NUM_PORTS-1:0]           read_valid;
    logic [NUM_PORTS-1:0][VC_W-1:0] read_vc;
    logic [NUM_PORTS-1:0]           va_valid;
    logic [NUM_PORTS-1:0][VC_W-1:0] va_vc;
    logic [NUM_PORTS-1:0]           st_valid;
    port_e [NUM_PORTS-1:0]          st_in_port;
    logic [NUM_PORTS-1:0][VC_W-1:0] st_vc;
    logic [NUM_PORTS-1:0]           st_tail;
  } sample_t;

  // One head of a group priority round
  typedef struct {
    int in_port;
    int group;
    int prio;
  } contender_t;

  // First VC of a group
  function automatic int group_vc(int group);
    return (group % 2 != 0) ? int'(recovery_vc(1'(group / 2), 0, NUM_VC, NUM_RVC)) :
        int'(normal_vc(1'(group / 2), 0, NUM_VC, NUM_RVC));
  endfunction

  // One flit waiting in an input VC
  class alloc_flit;
    flit_kind_e kind;
    port_e port;
    int prio;
    int switch_hold;
    int packet;
  endclass

  // Test knobs
  class alloc_knobs;
    int inject_percent = 50;
    int ready_percent = 90;
    int credit_delay_min = 2;
    int credit_delay_max = 12;
    int switch_percent = 3;
    int max_length = 5;
    bit random_prio = 1'b1;
    int age_limit = AGE_LIMIT;
    int starve_bound = STARVE_BOUND;
    bit inject = 1'b1;
    bit check_groups = 1'b0;
  endclass

  // Input fronts, output units and the checks between them
  class alloc_env;
    alloc_knobs knobs;
    alloc_flit queue[NUM_PORTS][NVC][$];
    int wait_cycles[NUM_PORTS][NVC];
    int link_busy[NUM_PORTS];
    bit active[NUM_PORTS][NVC];
    int active_port[NUM_PORTS][NVC];
    int active_vc[NUM_PORTS][NVC];
    bit allocated[NUM_PORTS][NVC];
    int counter[NUM_PORTS][NVC];
    int depth[NUM_PORTS][NVC];
    int pending[NUM_PORTS][$];
    int return_due[$];
    int return_port[$];
    int return_vc[$];
    drive_t current;
    int cycle;
    int errors;
    int next_packet;
    int flits_in;
    int flits_out;
    int spec_grants;
    int va_grants;
    int normal_reuse;
    int recovery_reuse;
    int switch_blocked;
    int max_wait;
    int tail_order[$];
    int first_group[NUM_PORTS];
    int group_contests;

    // Recovery VCs are bound by the model as the probe unit would
    bit bind_now[NUM_PORTS][NVC];
    int bind_out_port[NUM_PORTS][NVC];
    int bind_out_vc[NUM_PORTS][NVC];

    function new(alloc_knobs knobs);
      this.knobs = knobs;
      for (int o = 0; o < NUM_PORTS; o++) begin
        for (int w = 0; w < NVC; w++) begin
          depth[o][w]   = is_recovery(w) ? RVC_DEPTH : VC_DEPTH;
          counter[o][w] = depth[o][w];
        end
        first_group[o] = -1;
      end
      current = '0;
      current = next_drive();
    endfunction

    static function bit is_recovery(int vc);
      return vc_is_recovery(VC_W'(vc), NUM_VC, NUM_RVC);
    endfunction

    static function int group_of(int vc);
      return 2 * int'(vc_class(VC_W'(vc), NUM_VC, NUM_RVC)) + int'(is_recovery(vc));
    endfunction

    function void fail(string text);
      errors++;
      $error("cycle %0d: %s", cycle, text);
    endfunction

    // Queue one packet on an input VC
    function void add_packet(int in_port, int vc, int length, port_e route, int prio);
      for (int k = 0; k < length; k++) begin
        alloc_flit flit = new();
        if (length == 1) flit.kind = FLIT_SINGLE;
        else if (k == 0) flit.kind = FLIT_HEAD;
        else if (k == length - 1) flit.kind = FLIT_TAIL;
        else flit.kind = FLIT_BODY;
        flit.port = route;
        flit.prio = prio;
        flit.switch_hold = 0;
        if (k == 0 && !is_recovery(vc) && ($urandom_range(99) < knobs.switch_percent)) begin
          flit.switch_hold = $urandom_range(40, 5);
        end
        flit.packet = next_packet;
        queue[in_port][vc].push_back(flit);
      end
      next_packet++;
      flits_in += length;
    endfunction

    // Inject random packets at no more than one flit per cycle and port
    function void inject_random();
      for (int i = 0; i < NUM_PORTS; i++) begin
        int v;
        int length;
        port_e route;
        if (link_busy[i] != 0) begin
          link_busy[i]--;
          continue;
        end
        if ($urandom_range(99) >= knobs.inject_percent) continue;
        v = $urandom_range(NVC - 1);
        if (i == int'(PORT_LOCAL) && is_recovery(v)) continue;
        if (queue[i][v].size() > QUEUE_LIMIT) continue;
        do route = port_e'($urandom_range(NUM_PORTS - 1)); while (int'(route) == i);
        length = $urandom_range(knobs.max_length, 1);
        add_packet(i, v, length, route, knobs.random_prio ? $urandom_range(PRIO_TOP) : 0);
        link_busy[i] = length - 1;
      end
    endfunction

    // Fronts and output state for the next cycle
    function drive_t next_drive();
      drive_t d;
      d = '0;
      for (int i = 0; i < NUM_PORTS; i++) begin
        for (int v = 0; v < NVC; v++) begin
          if (queue[i][v].size() != 0) begin
            alloc_flit flit = queue[i][v][0];
            d.front_valid[i][v] = 1'b1;
            d.front_kind[i][v] = flit.kind;
            d.front_port[i][v] = flit.port;
            d.front_prio[i][v] = (wait_cycles[i][v] >= knobs.age_limit) ? PRIO_W'(PRIO_TOP)
                                                                  : PRIO_W'(flit.prio);
            d.front_switch[i][v] = flit.kind[0] && (flit.switch_hold != 0);
          end else begin
            d.front_kind[i][v] = FLIT_BODY;
            d.front_port[i][v] = PORT_LOCAL;
          end
        end
      end
      for (int o = 0; o < NUM_PORTS; o++) begin
        d.port_ready[o] = $urandom_range(99) < knobs.ready_percent;
        for (int w = 0; w < NVC; w++) begin
          d.vc_free[o][w]   = !allocated[o][w] && (!is_recovery(w) || counter[o][w] == depth[o][w]);
          d.credit_ok[o][w] = counter[o][w] > 0;
        end
      end
      for (int i = 0; i < NUM_PORTS; i++) begin
        for (int v = 0; v < NVC; v++) begin
          d.bind_load[i][v] = bind_now[i][v];
          d.bind_port[i][v] = port_e'(bind_out_port[i][v]);
          d.bind_vc[i][v]   = VC_W'(bind_out_vc[i][v]);
        end
      end
      return d;
    endfunction

    // Bind recovery heads to a free recovery VC of their class at their port
    // The head that has waited longest is bound first, as a fair probe unit would.
    function void bind_recovery();
      int heads[$];
      for (int i = 0; i < NUM_PORTS; i++) begin
        for (int v = 0; v < NVC; v++) begin
          if (!is_recovery(v) || active[i][v] || bind_now[i][v] || queue[i][v].size() == 0)
            continue;
          if (queue[i][v][0].kind[0]) heads.push_back(i * NVC + v);
        end
      end
      heads.shuffle();
      heads.rsort(x) with (wait_cycles[x/NVC][x%NVC]);
      foreach (heads[k]) begin
        int i = heads[k] / NVC;
        int v = heads[k] % NVC;
        int o = int'(queue[i][v][0].port);
        for (int w = 0; w < NVC; w++) begin
          if (!is_recovery(w) || group_of(w) != group_of(v)) continue;
          if (allocated[o][w] || counter[o][w] != depth[o][w]) continue;
          allocated[o][w] = 1'b1;
          bind_now[i][v] = 1'b1;
          bind_out_port[i][v] = o;
          bind_out_vc[i][v] = w;
          recovery_reuse++;
          break;
        end
      end
    endfunction

    // Non-speculative requests at one output that the model can see
    function bit nonspec_request(int o);
      if (!current.port_ready[o]) return 1'b0;
      foreach (pending[o][k]) begin
        if (current.credit_ok[o][pending[o][k]]) return 1'b1;
      end
      for (int i = 0; i < NUM_PORTS; i++) begin
        for (int v = 0; v < NVC; v++) begin
          if (current.front_valid[i][v] && active[i][v] && active_port[i][v] == o
              && current.credit_ok[o][active_vc[i][v]]) begin
            return 1'b1;
          end
        end
      end
      return 1'b0;
    endfunction

    // Check that no fully known input port of a higher class lost
    function void check_priority(sample_t s, int o, int granted_port, int granted_prio);
      for (int j = 0; j < NUM_PORTS; j++) begin
        bit known = 1'b1;
        bit all_above = 1'b1;
        int requests = 0;
        if (j == granted_port) continue;
        for (int v = 0; v < NVC; v++) begin
          if (!current.front_valid[j][v]) continue;
          if (!active[j][v]) begin
            known = 1'b0;
          end else if (current.credit_ok[active_port[j][v]][active_vc[j][v]]) begin
            requests++;
            if (active_port[j][v] != o || int'(current.front_prio[j][v]) <= granted_prio) begin
              all_above = 1'b0;
            end
          end
        end
        if (known && requests != 0 && all_above) begin
          fail($sformatf(
               "output %0d granted class %0d while port %0d asked only above it", o, granted_prio, j
               ));
        end
      end
    endfunction

    // Check that a VC grant went to a group of the top class at its output
    // A group that holds a VC not yet used by its head may have one requester
    // fewer than the model sees, so its class is only an upper bound. Such a
    // group is never taken as the loser, only as the winner.
    function void check_group_priority(sample_t s);
      for (int o = 0; o < NUM_PORTS; o++) begin
        int top[4];
        bit known[4];
        bit free_in[4];
        int granted;
        if (!s.va_valid[o] || int'(s.va_vc[o]) >= NVC) continue;

        // Find the top class of every group
        for (int g = 0; g < 4; g++) begin
          top[g]     = -1;
          known[g]   = 1'b1;
          free_in[g] = 1'b0;
        end
        for (int w = 0; w < NVC; w++) begin
          if (current.vc_free[o][w]) free_in[group_of(w)] = 1'b1;
        end
        foreach (pending[o][k]) known[group_of(pending[o][k])] = 1'b0;
        for (int i = 0; i < NUM_PORTS; i++) begin
          for (int v = 0; v < NVC; v++) begin
            if (!current.front_valid[i][v] || !current.front_kind[i][v][0] || active[i][v]
                || current.front_switch[i][v] || is_recovery(
                    v
                )) begin
              continue;
            end
            if (int'(current.front_port[i][v]) != o || !free_in[group_of(v)]) continue;
            if (int'(current.front_prio[i][v]) > top[group_of(v)]) begin
              top[group_of(v)] = int'(current.front_prio[i][v]);
            end
          end
        end

        // Compare the winner with every fully known group
        granted = group_of(int'(s.va_vc[o]));
        for (int g = 0; g < 4; g++) begin
          if (g != granted && known[g] && top[g] >= 0 && top[g] != top[granted]) group_contests++;
          if (g != granted && known[g] && top[g] > top[granted]) begin
            fail($sformatf(
                 "output %0d gave a VC to group %0d of class %0d while group %0d asked at class %0d",
                 o,
                 granted,
                 top[granted],
                 g,
                 top[g]
                 ));
          end
        end
      end
    endfunction

    // Check one cycle of grants and advance the model
    function void step(sample_t s);
      bit in_granted[NUM_PORTS];
      bit popped[NUM_PORTS][NVC];
      bit nonspec_at[NUM_PORTS];
      int heads_before[NUM_PORTS][4];
      int heads_read[NUM_PORTS][4];

      if (knobs.check_groups) check_group_priority(s);
      for (int o = 0; o < NUM_PORTS; o++) nonspec_at[o] = nonspec_request(o);

      // Count unread heads waiting for each output and group
      for (int i = 0; i < NUM_PORTS; i++) begin
        for (int v = 0; v < NVC; v++) begin
          if (current.front_valid[i][v] && current.front_kind[i][v][0] && !active[i][v]
              && !current.front_switch[i][v] && !is_recovery(
                  v
              )) begin
            heads_before[current.front_port[i][v]][group_of(v)]++;
          end
        end
      end

      // Check switch grants
      for (int o = 0; o < NUM_PORTS; o++) begin
        int i;
        int v;
        int w;
        alloc_flit flit;
        if (!s.st_valid[o]) continue;
        i = int'(s.st_in_port[o]);
        w = int'(s.st_vc[o]);
        if (i >= NUM_PORTS || w >= NVC) begin
          fail($sformatf("output %0d grant names port %0d vc %0d", o, i, w));
          continue;
        end
        if (in_granted[i]) fail($sformatf("input %0d granted twice", i));
        in_granted[i] = 1'b1;
        if (!s.read_valid[i]) begin
          fail($sformatf("output %0d granted input %0d without a read", o, i));
          continue;
        end
        v = int'(s.read_vc[i]);
        if (v >= NVC || !current.front_valid[i][v]) begin
          fail($sformatf("input %0d read empty vc %0d", i, v));
          continue;
        end
        flit = queue[i][v][0];
        if (!current.credit_ok[o][w])
          fail($sformatf("output %0d vc %0d granted without credit", o, w));
        if (!current.port_ready[o]) fail($sformatf("output %0d granted while not ready", o));
        if (s.st_tail[o] != flit.kind[1]) fail($sformatf("output %0d tail mark wrong", o));
        check_priority(s, o, i, int'(current.front_prio[i][v]));
        if (flit.kind[0] && is_recovery(v)) begin
          if (!active[i][v] || active_port[i][v] != o || active_vc[i][v] != w) begin
            fail($sformatf("recovery head %0d.%0d left on %0d vc %0d outside its bind", i, v, o, w
                 ));
          end
          if (flit.kind[1]) active[i][v] = 1'b0;
        end else if (flit.kind[0]) begin
          bit spec = s.va_valid[o] && int'(s.va_vc[o]) == w;
          if (current.front_switch[i][v]) fail($sformatf("switching head %0d.%0d granted", i, v));
          if (active[i][v]) fail($sformatf("head of active vc %0d.%0d", i, v));
          if (flit.port != port_e'(o)) fail($sformatf("head %0d.%0d sent to %0d", i, v, o));
          if (group_of(w) != group_of(v)) fail($sformatf("vc %0d.%0d got output vc %0d", i, v, w));
          heads_read[o][group_of(v)]++;
          if (spec) begin
            spec_grants++;
            if (nonspec_at[o]) fail($sformatf("speculative grant at %0d beside a request", o));
          end else begin
            int found[$] = pending[o].find_first_index(x) with (x == w);
            if (found.size() == 0)
              fail($sformatf("head %0d.%0d used vc %0d it was not given", i, v, w));
            else pending[o].delete(found[0]);
          end
          if (!flit.kind[1]) begin
            active[i][v] = 1'b1;
            active_port[i][v] = o;
            active_vc[i][v] = w;
          end
        end else begin
          if (!active[i][v] || active_port[i][v] != o || active_vc[i][v] != w) begin
            fail($sformatf("body of %0d.%0d left on %0d vc %0d", i, v, o, w));
          end
          if (flit.kind[1]) active[i][v] = 1'b0;
        end
        if (flit.kind[1]) tail_order.push_back(i);
        popped[i][v] = 1'b1;
        flits_out++;
      end
      for (int i = 0; i < NUM_PORTS; i++) begin
        if (s.read_valid[i] && !in_granted[i]) fail($sformatf("input %0d read without a grant", i));
      end

      // Check VC allocations
      for (int o = 0; o < NUM_PORTS; o++) begin
        int w;
        if (!s.va_valid[o]) continue;
        w = int'(s.va_vc[o]);
        va_grants++;
        if (first_group[o] < 0 && w < NVC) first_group[o] = group_of(w);
        if (w >= NVC || !current.vc_free[o][w]) begin
          fail($sformatf("output %0d handed out vc %0d that is not free", o, w));
          continue;
        end
        if (!is_recovery(w) && counter[o][w] != depth[o][w]) normal_reuse++;
        if (is_recovery(w)) recovery_reuse++;
        if (!(s.st_valid[o] && int'(s.st_vc[o]) == w && popped[s.st_in_port[o]][s.read_vc[s.st_in_port[o]]]
              && queue[s.st_in_port[o]][s.read_vc[s.st_in_port[o]]][0].kind[0])) begin
          pending[o].push_back(w);
        end
      end
      for (int o = 0; o < NUM_PORTS; o++) begin
        for (int g = 0; g < 4; g++) begin
          int given = 0;
          foreach (pending[o][k]) given += int'(group_of(pending[o][k]) == g);
          if (given > heads_before[o][g] - heads_read[o][g]) begin
            fail($sformatf(
                 "output %0d group %0d holds %0d VCs for %0d heads",
                 o,
                 g,
                 given,
                 heads_before[o][g] - heads_read[o][g]
                 ));
          end
        end
      end

      // Update output units
      for (int o = 0; o < NUM_PORTS; o++) begin
        if (s.va_valid[o] && s.va_vc[o] < NVC) allocated[o][s.va_vc[o]] = 1'b1;
        if (s.st_valid[o] && s.st_vc[o] < NVC) begin
          int w = int'(s.st_vc[o]);
          counter[o][w]--;
          if (counter[o][w] < 0) fail($sformatf("output %0d vc %0d credit below zero", o, w));
          return_due.push_back(cycle + $urandom_range(knobs.credit_delay_max, knobs.credit_delay_min
                               ));
          return_port.push_back(o);
          return_vc.push_back(w);
          if (s.st_tail[o]) allocated[o][w] = 1'b0;
        end
      end
      for (int k = return_due.size() - 1; k >= 0; k--) begin
        if (return_due[k] <= cycle) begin
          counter[return_port[k]][return_vc[k]]++;
          return_due.delete(k);
          return_port.delete(k);
          return_vc.delete(k);
        end
      end

      // Update input fronts
      for (int i = 0; i < NUM_PORTS; i++) begin
        for (int v = 0; v < NVC; v++) begin
          if (popped[i][v]) begin
            void'(queue[i][v].pop_front());
            wait_cycles[i][v] = 0;
          end else if (queue[i][v].size() != 0) begin
            if (queue[i][v][0].switch_hold != 0) begin
              queue[i][v][0].switch_hold--;
              switch_blocked++;
            end else begin
              wait_cycles[i][v]++;
              if (wait_cycles[i][v] > max_wait) max_wait = wait_cycles[i][v];
              if (wait_cycles[i][v] == knobs.starve_bound) begin
                fail($sformatf("vc %0d.%0d starved for %0d cycles", i, v, knobs.starve_bound));
              end
            end
          end
        end
      end
      // Take the binds of this cycle and place new ones
      for (int i = 0; i < NUM_PORTS; i++) begin
        for (int v = 0; v < NVC; v++) begin
          if (!bind_now[i][v]) continue;
          bind_now[i][v] = 1'b0;
          active[i][v] = 1'b1;
          active_port[i][v] = bind_out_port[i][v];
          active_vc[i][v] = bind_out_vc[i][v];
        end
      end
      bind_recovery();
      if (knobs.inject) inject_random();

      cycle++;
      current = next_drive();
    endfunction

    function bit drained();
      for (int i = 0; i < NUM_PORTS; i++) begin
        for (int v = 0; v < NVC; v++) begin
          if (queue[i][v].size() != 0) return 1'b0;
        end
      end
      return return_due.size() == 0;
    endfunction

    // Check that every VC came back
    function void check_idle();
      for (int o = 0; o < NUM_PORTS; o++) begin
        if (pending[o].size() != 0)
          fail($sformatf("output %0d kept %0d VCs", o, pending[o].size()));
        for (int w = 0; w < NVC; w++) begin
          if (allocated[o][w]) fail($sformatf("output %0d vc %0d still allocated", o, w));
          if (counter[o][w] != depth[o][w]) fail($sformatf("output %0d vc %0d credits lost", o, w));
        end
      end
      for (int i = 0; i < NUM_PORTS; i++) begin
        for (int v = 0; v < NVC; v++) begin
          if (active[i][v]) fail($sformatf("input vc %0d.%0d still active", i, v));
        end
      end
      if (flits_in != flits_out) fail($sformatf("%0d flits in, %0d out", flits_in, flits_out));
    endfunction
  endclass

endpackage
